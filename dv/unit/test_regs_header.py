"""The register header against the register tables of the interface specification."""

import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "fm_mlse_regs.h"
SPEC = ROOT / "doc" / "interface.rst"


# Header
def header_values() -> dict:
    """Every #define of the header as a number, or as a function for a macro with arguments"""
    values = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define (\w+)(\(([\w, ]*)\))? (.+)$", line)
        if not match or "##" in line:
            continue
        name, args, body = match.group(1), match.group(3), match.group(4)
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body).replace("(uint32_t)", "")
        if args is not None:
            values[name] = eval(f"lambda {args}: {body}", values)
        elif not body.startswith('"'):
            values[name] = eval(body, values)
    values.pop("__builtins__", None)
    return values


# Specification
def table_rows(title: str, lines=None) -> list[list[str]]:
    """Rows below the header row of the list-table with that title, each a list of its cells"""
    lines = SPEC.read_text().splitlines() if lines is None else lines
    start = lines.index(f".. list-table::{' ' + title if title else ''}")
    rows = []
    for line in lines[start + 1:]:
        if line and not line.startswith(" "):
            break
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    return rows[1:]


def section(heading: str) -> list[str]:
    lines = SPEC.read_text().splitlines()
    start = lines.index(heading)
    end = next(i for i in range(start + 2, len(lines)) if set(lines[i]) == {"-"})
    return lines[start:end - 1]


def fields(cell: str) -> dict[str, tuple[int, int]]:
    """Fields of a register cell as description: (high bit, low bit)"""
    items, depth, current = [], 0, ""
    for char in cell:
        depth += char == "("
        depth -= char == ")"
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    items.append(current.strip())
    out = {}
    for item in items:
        match = re.match(r"^(\d+)(?::(\d+))? (.+)$", item)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            text = re.sub(r"\s*\(.*\)", "", match.group(3)).strip()
            out[text] = (high, low)
    return out


def offset_range(cell: str) -> tuple[int, int]:
    numbers = [int(value, 16) for value in re.findall(r"0x[0-9A-Fa-f]+", cell)]
    return numbers[0], numbers[-1]


@pytest.fixture(scope="module")
def header():
    return header_values()


@pytest.fixture(scope="module")
def registers():
    table = {}
    for title in ("Global registers", "Context registers (offset inside the context block)"):
        for row in table_rows(title):
            table[row[1]] = row
    return table


# Registers whose offset is one address per index
INDEXED = {"INIT_TAPS": "FM_CTX_INIT_TAP", "KNOWN": "FM_CTX_KNOWN",
           "FF_INIT_TAPS": "FM_CTX_FF_INIT_TAP", "SUBSET": "FM_CTX_SUBSET",
           "SAVED_TAPS": "FM_CTX_SAVED_TAP", "SAVED_FF_TAPS": "FM_CTX_SAVED_FF_TAP"}
GLOBAL = {"ID", "BUILD0", "BUILD1", "GLB_ERR", "GLB_IRQ_EN", "DROP_COUNT"}

# Fields with a SHIFT and a MASK in the header, by register and description in the table
FIELDS = {
    "BUILD0": {"states": "FM_BUILD0_STATES", "contexts": "FM_BUILD0_CONTEXTS",
               "lanes": "FM_BUILD0_LANES"},
    "BUILD1": {"taps": "FM_BUILD1_TAPS", "filter taps": "FM_BUILD1_FF_TAPS",
               "M_max": "FM_BUILD1_M_MAX", "RLS": "FM_BUILD1_RLS",
               "timing epoch": "FM_BUILD1_TIMING",
               "two-antenna combining": "FM_BUILD1_TWO_ANTENNAS"},
    "STATUS": {"reasons of the last refused commit or enable": "FM_STATUS_REASONS"},
    "TRELLIS": {"log2 M": "FM_TRELLIS_M_LOG", "n": "FM_TRELLIS_N", "k": "FM_TRELLIS_K",
                "Z": "FM_TRELLIS_Z", "ν": "FM_TRELLIS_NU", "L": "FM_TRELLIS_L",
                "init_state": "FM_TRELLIS_INIT_STATE"},
    "EST": {"estimator": "FM_EST_KIND", "bm_shift": "FM_EST_BM_SHIFT", "blind": "FM_EST_BLIND",
            "from_saved": "FM_EST_FROM_SAVED", "two_antennas": "FM_EST_TWO_ANTENNAS",
            "forgetting factor": "FM_EST_FORGET"},
    "MU": {"μ": "FM_MU_MU", "front-filter μ": "FM_MU_FF_MU"},
    "PHASE": {"γ1": "FM_PHASE_G1", "γ2": "FM_PHASE_G2"},
    "FF": {"mode": "FM_FF_MODE", "taps N_f": "FM_FF_TAPS", "base": "FM_FF_BASE",
           "init": "FM_FF_INIT"},
    "BURST": {"pre_len": "FM_BURST_PRE_LEN", "tail_len": "FM_BURST_TAIL_LEN",
              "tb_depth": "FM_BURST_TB_DEPTH", "sova_win": "FM_BURST_SOVA_WIN"},
    "OUTPUT": {"lock_thr": "FM_OUTPUT_LOCK_THR", "llr_shift": "FM_OUTPUT_LLR_SHIFT"},
    "POOL": {"slot base": "FM_POOL_SLOT_BASE", "RLS base": "FM_POOL_RLS_BASE"},
    "TIMING_GAIN": {"γ_t1": "FM_TIMING_GAIN_G1", "γ_t2 of the timing loop": "FM_TIMING_GAIN_G2"},
}

# Single-bit fields that the header gives as one mask
BITS = {
    "GLB_ERR": {"commit refused": "FM_GLB_COMMIT_REFUSED",
                "beat dropped for a context that does not accept samples": "FM_GLB_BEAT_DROPPED",
                "burst error": "FM_GLB_BURST_ERROR", "abort": "FM_GLB_ABORT",
                "saturation": "FM_GLB_SATURATION", "frozen write refused": "FM_GLB_FROZEN_WRITE"},
    "CTRL": {"enable": "FM_CTRL_ENABLE", "reset": "FM_CTRL_RESET", "commit": "FM_CTRL_COMMIT"},
    "STATUS": {"frozen": "FM_STATUS_FROZEN", "active configuration present": "FM_STATUS_ACTIVE",
               "in burst": "FM_STATUS_IN_BURST", "check busy": "FM_STATUS_CHECK_BUSY"},
    "ERR": {"commit or enable refused": "FM_ERR_REFUSED",
            "frozen write refused": "FM_ERR_FROZEN_WRITE", "short burst": "FM_ERR_SHORT",
            "odd count": "FM_ERR_ODD", "aborted": "FM_ERR_ABORTED",
            "saturation": "FM_ERR_SATURATION", "sample dropped": "FM_ERR_DROPPED"},
    "TIMING": {"enable": "FM_TIMING_ENABLE"},
    "SAVED_FF": {"the saved state holds filter taps": "FM_SAVED_FF_VALID"},
    "SAVED_TIMING": {"the saved state holds an epoch and a drift": "FM_SAVED_TIMING_VALID"},
    "SAVED_ANTENNAS": {"the saved state was written by a two-antenna burst":
                       "FM_SAVED_TWO_ANTENNAS"},
}

# Build check reasons by bit, in the order of the table
REASONS = ["FM_REASON_TRELLIS", "FM_REASON_TAPS", "FM_REASON_ESTIMATOR", "FM_REASON_FILTER",
           "FM_REASON_BURST", "FM_REASON_TABLE", "FM_REASON_POOL", "FM_REASON_FEATURE",
           "FM_REASON_TIMING", "FM_REASON_ANTENNAS"]


def test_offsets(header, registers):
    assert len(registers) > 40
    for name, row in registers.items():
        first, last = offset_range(row[0])
        if name in INDEXED:
            macro = header[INDEXED[name]]
            assert macro(0) == first, name
            assert macro((last - first) // 4) == last, name
        elif name in GLOBAL:
            assert header[f"FM_REG_{name}"] == first, name
        else:
            assert header[f"FM_CTX_{name}"] == first, name


def test_fields(header, registers):
    for name, expected in FIELDS.items():
        table = fields(registers[name][3])
        for text, macro in expected.items():
            assert text in table, f"{name}: no field '{text}' in the table"
            high, low = table[text]
            assert header[f"{macro}_SHIFT"] == low, f"{name}.{text}"
            assert header[f"{macro}_MASK"] == ((1 << (high - low + 1)) - 1) << low, \
                f"{name}.{text}"
    for name, expected in BITS.items():
        table = fields(registers[name][3])
        for text, macro in expected.items():
            assert text in table, f"{name}: no field '{text}' in the table"
            high, low = table[text]
            assert high == low and header[macro] == 1 << low, f"{name}.{text}"


def test_enumerations(header, registers):
    est = registers["EST"][3]
    assert "(0 fixed, 1 LMS, 2 RLS)" in est
    assert (header["FM_EST_FIXED"], header["FM_EST_LMS"], header["FM_EST_RLS"]) == (0, 1, 2)
    assert "(0 one antenna, 1 two)" in est
    assert "(0 bypass, 1 per survivor, 2 shared)" in registers["FF"][3]
    assert (header["FM_FF_BYPASS"], header["FM_FF_SURVIVOR"], header["FM_FF_SHARED"]) == (0, 1, 2)
    assert "0xE000 .. 0xFFC0" in SPEC.read_text()
    assert (header["FM_EST_FORGET_MIN"], header["FM_EST_FORGET_MAX"]) == (0xE000, 0xFFC0)
    assert registers["ID"][3] == "0x464D4C01" and header["FM_ID_VALUE"] == 0x464D4C01


def test_reasons(header):
    bits = [int(row[0]) for row in table_rows("Build check reasons (STATUS 17:8)")]
    assert bits == list(range(8, 8 + len(REASONS)))
    for bit, macro in zip(bits, REASONS):
        assert header[macro] == 1 << bit, macro
    assert header["FM_STATUS_REASONS_MASK"] == sum(1 << bit for bit in bits)


def test_build_limits(header):
    cells = {row[0]: row[1:] for row in table_rows("", section("Builds"))}

    def number(cell):
        return int(re.search(r"\d+", cell).group(0))

    for index, build in enumerate(("LARGE", "SMALL")):
        assert header[f"FM_{build}_CONTEXTS"] == number(cells["contexts"][index])
        assert header[f"FM_{build}_TAPS"] == number(cells["channel taps (L + 1)"][index])
        assert header[f"FM_{build}_FF_TAPS"] == number(cells["T/2 front-filter taps"][index])
        assert header[f"FM_{build}_TABLE_ENTRIES"] == \
            number(cells["code table entries (C·U)"][index])
    text = " ".join(SPEC.read_text().split())
    assert "The pool has 512 rows in the large build and 128 in the small build" in text
    assert header["FM_LARGE_POOL_ROWS"] == 512 and header["FM_SMALL_POOL_ROWS"] == 128
    assert "which has 256 rows in the large build" in text
    assert header["FM_LARGE_RLS_POOL_ROWS"] == 256


def test_status_beats(header, registers):
    text = " ".join(SPEC.read_text().split())
    assert "the block sends 3 + T status beats" in text
    assert "sends F more" in text and "with the timing epoch sends 2 more" in text
    for taps in (4, 8):
        assert header["FM_STATUS_BEATS"](taps) == 3 + taps
        assert header["FM_STATUS_BEATS_FF"](taps, 2 * taps) == 3 + 3 * taps
        assert header["FM_STATUS_BEATS_TIMING"](taps) == 5 + taps
        assert header["FM_BEAT_EPOCH_INDEX"](taps) == 3 + taps
    assert "bits 17:0 final best metric, bit 24 lock, bit 25 short, bit 26 odd count, bit 27 " \
           "aborted, bit 28 saturation seen in the burst" in text
    assert header["FM_BEAT_METRIC_MASK"] == (1 << 18) - 1
    flags = ["FM_BEAT_LOCK", "FM_BEAT_SHORT", "FM_BEAT_ODD", "FM_BEAT_ABORTED", "FM_BEAT_SATURATED"]
    for bit, macro in zip(range(24, 29), flags):
        assert header[macro] == 1 << bit, macro
        # LAST_FLAGS holds bits 31:24 of status beat 0
        assert header[macro.replace("BEAT", "FLAGS")] == 1 << (bit - 24), macro
    assert registers["LAST_FLAGS"][3] == "bits 31:24 of the last status beat 0"


def test_context_address(header):
    assert header["FM_CTX_ADDR"](3, header["FM_CTX_SAVED_ANTENNAS"]) == 0x1000 + 3 * 0x400 + 0x2B8
