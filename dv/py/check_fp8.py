#!/usr/bin/env python3
# ============================================================================
# check_fp8.py : exact rational check of E4M3 and float-output commands
# ============================================================================
import argparse
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

from check_int import declaration_problem, decode, retired_commands, stray_writes

SPAD_BYTES = 65536 * 32
OP_GEMM = 1
IN_I8_I4 = 1
IN_E4_E4 = 2
OUT_I8 = 0
OUT_E4M3 = 1
OUT_BF16 = 2
OUT_FP32 = 3
POLICY_ZERO = 1

# E4M3 values are integer multiples of 2^-9, so products are multiples of 2^-18
E4M3_UNIT_EXP = 9


# ============================================================================
# Output formats
# ============================================================================
class FloatFormat:
    def __init__(self, name, width, exp_bits, man_bits, max_bits, nan_bits):
        self.name = name
        self.width = width
        self.exp_bits = exp_bits
        self.man_bits = man_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.min_exp = 1 - self.bias
        self.max_bits = max_bits
        self.nan_bits = nan_bits
        self.max_value = self.value(max_bits)

    def value(self, code):
        exponent = (code >> self.man_bits) & ((1 << self.exp_bits) - 1)
        mantissa = code & ((1 << self.man_bits) - 1)
        if exponent == 0:
            magnitude = Fraction(mantissa) * Fraction(2) ** (self.min_exp - self.man_bits)
        else:
            magnitude = Fraction((1 << self.man_bits) + mantissa) * Fraction(2) ** (
                exponent - self.bias - self.man_bits
            )
        return -magnitude if code >> (self.width - 1) else magnitude


FORMATS = {
    OUT_E4M3: FloatFormat("E4M3", 8, 4, 3, 0x7E, 0x7F),
    OUT_BF16: FloatFormat("BF16", 16, 8, 7, 0x7F7F, 0x7FC0),
    OUT_FP32: FloatFormat("FP32", 32, 8, 23, 0x7F7FFFFF, 0x7FC00000),
}


def floor_log2(value):
    """Largest e with 2^e <= value, for a positive Fraction."""
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    return exponent


def round_half_even(value):
    """Nearest integer to a Fraction, ties to even."""
    floor = value.numerator // value.denominator
    remainder = value - floor
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and floor & 1):
        floor += 1
    return floor


def encode_float(x, fmt):
    """Rounds x once to fmt, ties to even, then limits it to the largest finite value."""
    if x == 0:
        return 0, False
    sign = 1 if x < 0 else 0
    magnitude = -x if sign else x

    # one rounding at the quantum of the binade, with no upper exponent limit
    quantum_exp = max(floor_log2(magnitude), fmt.min_exp) - fmt.man_bits
    quantum = Fraction(2) ** quantum_exp
    steps = round_half_even(magnitude / quantum)
    rounded = steps * quantum

    saturated = rounded > fmt.max_value
    if saturated:
        return (sign << (fmt.width - 1)) | fmt.max_bits, True
    if steps == 0:
        return sign << (fmt.width - 1), False

    if rounded < Fraction(2) ** fmt.min_exp:
        code = steps
    else:
        exponent = floor_log2(rounded)
        mantissa = rounded / Fraction(2) ** (exponent - fmt.man_bits) - (1 << fmt.man_bits)
        assert mantissa.denominator == 1
        code = ((exponent + fmt.bias) << fmt.man_bits) | int(mantissa)
    return (sign << (fmt.width - 1)) | code, False


# ============================================================================
# E4M3 inputs
# ============================================================================
def e4m3_table():
    """Units of 2^-9 and a NaN mask for every byte, checked against ml_dtypes."""
    codes = np.arange(256, dtype=np.uint8)
    decoded = codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    nan = np.isnan(decoded)
    units = np.where(nan, 0.0, decoded * (1 << E4M3_UNIT_EXP)).astype(np.int64)

    for code in range(256):
        sign = -1 if code & 0x80 else 1
        exponent = (code >> 3) & 0xF
        fraction = code & 7
        if code & 0x7F == 0x7F:
            assert nan[code], f"E4M3 {code:#04x} is not NaN in ml_dtypes"
            continue
        if exponent == 0:
            own = sign * fraction
        else:
            own = sign * (8 + fraction) << (exponent - 1)
        assert not nan[code] and own == units[code], f"E4M3 {code:#04x} decodes differently"
    return units, nan


E4M3_UNITS, E4M3_NAN = e4m3_table()


def check_encodings():
    """Cross-checks the own encoder against ml_dtypes and NumPy on sample values."""
    samples = [Fraction(v) for v in (1, -1, 448, -448, 0.5, 3.75, 2 ** -9, 2 ** -7)]
    samples += [Fraction(2) ** -133, Fraction(2) ** -149, Fraction(5, 3), Fraction(-7, 11)]
    for value in samples:
        code, _ = encode_float(value, FORMATS[OUT_FP32])
        own = np.array([code], dtype=np.uint32).view(np.float32)[0]
        assert own == np.float32(float(value)), f"FP32 of {value} differs from NumPy"
        code, _ = encode_float(value, FORMATS[OUT_BF16])
        own = np.array([code], dtype=np.uint16).view(ml_dtypes.bfloat16)[0]
        assert float(own) == float(ml_dtypes.bfloat16(float(value))), f"BF16 of {value} differs"
        if abs(value) <= 448:
            code, _ = encode_float(value, FORMATS[OUT_E4M3])
            own = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn)[0]
            expected = ml_dtypes.float8_e4m3fn(float(value))
            assert float(own) == float(expected), f"E4M3 of {value} differs from ml_dtypes"


# ============================================================================
# Operands
# ============================================================================
def gather_a(d, memory):
    """Raw A bytes (M x K) and a mask of the elements that are read."""
    m_count = d["m"]
    if d["opcode"] == OP_GEMM:
        start = 32 * (d["a_base"] + np.arange(m_count, dtype=np.int64) * d["a_stride"])
        index = start[:, None] + np.arange(d["k"], dtype=np.int64)[None, :]
        return memory[index], np.ones(index.shape, dtype=bool)

    channels = d["ch"]
    raw = np.zeros((m_count, d["k"]), dtype=np.uint8)
    read = np.zeros((m_count, d["k"]), dtype=bool)
    pixel = np.arange(m_count, dtype=np.int64)
    row = pixel // d["ow"]
    column = pixel % d["ow"]
    for kh in range(d["kh"]):
        for kw in range(d["kw"]):
            y = row * d["conv_stride"] - d["pad_top"] + kh * d["dilation"]
            x = column * d["conv_stride"] - d["pad_left"] + kw * d["dilation"]
            inside = (y >= 0) & (y < d["height"]) & (x >= 0) & (x < d["width"])
            start = np.where(inside, 32 * (d["a_base"] + (y * d["width"] + x) * d["a_stride"]), 0)
            index = start[:, None] + np.arange(channels, dtype=np.int64)[None, :]
            first = (kh * d["kw"] + kw) * channels
            raw[:, first : first + channels] = np.where(inside[:, None], memory[index], 0)
            read[:, first : first + channels] = inside[:, None]
    return raw, read


def gather_b(d, memory):
    """B as raw bytes (8-bit) or signed values (INT4), K x N."""
    start = 32 * (d["b_base"] + np.arange(d["k"], dtype=np.int64) * d["b_stride"])
    columns = np.arange(d["n"], dtype=np.int64)
    if d["in_fmt"] == IN_I8_I4:
        packed = memory[start[:, None] + (columns // 2)[None, :]].astype(np.int64)
        nibble = (packed >> (4 * (columns & 1))[None, :]) & 0xF
        return np.where(nibble >= 8, nibble - 16, nibble)
    return memory[start[:, None] + columns[None, :]]


def parameters(d, memory):
    records = []
    for n in range(d["n"]):
        offset = 32 * d["p_base"] + 8 * n
        record = bytes(memory[offset : offset + 8])
        bias = int.from_bytes(record[0:4], "little", signed=True)
        scale = int.from_bytes(record[4:6], "little", signed=True)
        records.append((bias, scale, record[6] & 0x3F))
    return records


def accumulate(d, memory):
    """Exact accumulators in LSB units, the NaN mask and the LSB exponent."""
    raw_a, read_a = gather_a(d, memory)
    b = gather_b(d, memory)
    if d["in_fmt"] != IN_E4_E4:
        if d["in_fmt"] != IN_I8_I4:
            b = b.view(np.int8).astype(np.int64)
        acc = raw_a.view(np.int8).astype(np.int64) @ b
        return acc, np.zeros(acc.shape, dtype=bool), 0

    a_units = E4M3_UNITS[raw_a]
    b_units = E4M3_UNITS[b]
    a_nan = E4M3_NAN[raw_a] & read_a
    b_nan = E4M3_NAN[b]
    if d["nan_policy"] == POLICY_ZERO:
        nan = np.zeros((d["m"], d["n"]), dtype=bool)
    else:
        nan = a_nan.any(axis=1)[:, None] | b_nan.any(axis=0)[None, :]

    # a K of 65,536 stays within int64: |sum| < 2^16 x 2^36
    acc = a_units @ b_units
    return acc, nan, 2 * E4M3_UNIT_EXP


# ============================================================================
# Output stage
# ============================================================================
def post_element(acc, nan, record, d, lsb_exp):
    """Returns the output code of one element."""
    bias, scale, shift = record
    fmt = FORMATS.get(d["out_fmt"])
    if nan:
        return fmt.nan_bits if fmt else 0

    product = (int(acc) + bias) * scale
    if fmt is None:
        result = round_half_even(Fraction(product, 1 << shift))
        if d["clamp_lo_en"]:
            result = max(result, d["clamp_lo"])
        if d["clamp_hi_en"]:
            result = min(result, d["clamp_hi"])
        return min(max(result, -128), 127) & 0xFF

    value = Fraction(product, 1 << shift)
    if d["clamp_lo_en"]:
        value = max(value, Fraction(d["clamp_lo"]))
    if d["clamp_hi_en"]:
        value = min(value, Fraction(d["clamp_hi"]))
    code, _ = encode_float(value / (1 << lsb_exp), fmt)
    return code


def expected_bytes(d, memory):
    acc, nan, lsb_exp = accumulate(d, memory)
    records = parameters(d, memory)
    width = FORMATS[d["out_fmt"]].width // 8 if d["out_fmt"] in FORMATS else 1
    out = np.zeros((d["m"], d["n"] * width), dtype=np.uint8)
    for m in range(d["m"]):
        for n in range(d["n"]):
            code = post_element(acc[m, n], nan[m, n], records[n], d, lsb_exp)
            out[m, n * width : (n + 1) * width] = list(code.to_bytes(width, "little"))
    return out, width


# ============================================================================
# Comparison
# ============================================================================
def check_command(record, retire):
    d = decode(record.words)
    d["nan_policy"] = (record.words[0] >> 8) & 1
    memory = np.zeros(SPAD_BYTES, dtype=np.uint8)
    for name in ("A", "B", "P"):
        lo, _, data = record.regions[name]
        memory[32 * lo : 32 * lo + len(data)] = np.frombuffer(data, dtype=np.uint8)
    expected, width = expected_bytes(d, memory)

    c_lo, c_hi, before = record.regions["C"]
    if retire.region is None:
        return ["no result region in the retirement record"]
    _, seen_lo, seen_hi, seen = retire.region
    if (seen_lo, seen_hi) != (c_lo, c_hi):
        return [f"C region [{seen_lo}, {seen_hi}) differs from [{c_lo}, {c_hi})"]
    seen = np.frombuffer(seen, dtype=np.uint8)
    unchanged = np.frombuffer(before, dtype=np.uint8).copy()

    rows = 32 * (d["c_base"] - c_lo + np.arange(d["m"], dtype=np.int64) * d["c_stride"])
    index = rows[:, None] + np.arange(d["n"] * width, dtype=np.int64)[None, :]
    problems = []
    wrong = np.argwhere(seen[index] != expected)
    elements = sorted({(int(m), int(column) // width) for m, column in wrong})
    for m, n in elements[:8]:
        span = slice(n * width, (n + 1) * width)
        want = int.from_bytes(bytes(expected[m, span]), "little")
        got = int.from_bytes(bytes(seen[index[m, span]]), "little")
        problems.append(f"C({m},{n}) expected {want:#0{2 * width + 2}x} seen {got:#0{2 * width + 2}x}")
    if len(elements) > 8:
        problems.append(f"{len(elements)} elements differ")

    return problems + stray_writes(seen, unchanged, index, c_lo)


def selected(d):
    return d["in_fmt"] == IN_E4_E4 or d["out_fmt"] in FORMATS


def main():
    parser = argparse.ArgumentParser(description="Check E4M3 and float-output commands of a trace.")
    parser.add_argument("trace")
    args = parser.parse_args()
    check_encodings()

    passed = failed = 0
    tally = {"skipped": 0}
    for record, event in retired_commands(args.trace, tally):
        d = decode(record.words)

        # E4M3 inputs or a float output, retired OK by the model and the engine
        if not selected(d):
            continue
        if record.code != 0 or event.code not in (-1, 0):
            tally["skipped"] += 1
            continue
        problems = check_command(record, event)
        if problems:
            failed += 1
            kind = "GEMM" if d["opcode"] == OP_GEMM else "CONV"
            print(
                f"FAIL slot {record.slot} {kind} in_fmt {d['in_fmt']} out_fmt {d['out_fmt']} "
                f"M {d['m']} N {d['n']} K {d['k']}"
            )
            for problem in problems:
                print(f"  {problem}")
        else:
            passed += 1

    print(f"{passed} passed, {failed} failed, {tally['skipped']} skipped")
    problem = declaration_problem(tally, passed + failed, "fp8_commands")
    if problem:
        print(f"FAIL {problem}")
    return 1 if failed or problem else 0


if __name__ == "__main__":
    sys.exit(main())
