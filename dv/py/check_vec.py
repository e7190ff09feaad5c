#!/usr/bin/env python3
# ============================================================================
# check_vec.py : float64 check of vector unit results against error bounds
# ============================================================================
import argparse
import math
import sys

import ml_dtypes
import numpy as np

OP_SOFTMAX = 1
OP_LAYERNORM = 2
OP_RMSNORM = 3
FMT_FP32 = 0
FMT_BF16 = 1
FMT_E4M3 = 2
POLICY_ZERO = 1
LANES = 16
U = 2.0**-24
MAX_PROBLEMS = 8

OP_NAMES = {OP_SOFTMAX: "SOFTMAX", OP_LAYERNORM: "LAYERNORM", OP_RMSNORM: "RMSNORM"}
FMT_NAMES = {FMT_FP32: "FP32", FMT_BF16: "BF16", FMT_E4M3: "E4M3"}


# ============================================================================
# Formats
# ============================================================================
class Format:
    def __init__(self, nbytes, precision, exp_min, exp_max, max_value, max_odd):
        self.nbytes = nbytes
        self.precision = precision
        self.exp_min = exp_min
        self.exp_max = exp_max
        self.max_value = max_value
        self.max_odd = max_odd
        self.max_ulp = 2.0 ** (exp_max - precision + 1)

    def ulp(self, values):
        magnitude = np.abs(values)
        exponent = np.full(magnitude.shape, self.exp_min, dtype=np.int64)
        nonzero = (magnitude > 0) & np.isfinite(magnitude)
        exponent[nonzero] = np.maximum(np.floor(np.log2(magnitude[nonzero])), self.exp_min)
        return np.ldexp(1.0, exponent - (self.precision - 1))


FORMATS = {
    FMT_FP32: Format(4, 24, -126, 127, float(np.finfo(np.float32).max), True),
    FMT_BF16: Format(2, 8, -126, 127, float(ml_dtypes.finfo(ml_dtypes.bfloat16).max), True),
    FMT_E4M3: Format(1, 4, -6, 8, 448.0, False),
}


def decode_values(raw, fmt, flush):
    """Values of little-endian elements in float64, subnormals flushed to a signed
    zero when flush is set (FP32 and BF16 inputs)."""
    if fmt == FMT_FP32:
        bits = np.frombuffer(raw, dtype="<u4")
        with np.errstate(invalid="ignore"):
            values = bits.view(np.float32).astype(np.float64)
        subnormal = (((bits >> 23) & 0xFF) == 0) & ((bits & 0x7FFFFF) != 0)
    elif fmt == FMT_BF16:
        bits = np.frombuffer(raw, dtype="<u2")
        values = bits.view(ml_dtypes.bfloat16).astype(np.float64)
        subnormal = (((bits >> 7) & 0xFF) == 0) & ((bits & 0x7F) != 0)
    else:
        bits = np.frombuffer(raw, dtype=np.uint8)
        values = bits.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
        subnormal = np.zeros(bits.shape, dtype=bool)
    if flush:
        values = np.where(subnormal, np.copysign(0.0, values), values)
    return values, bits


# ============================================================================
# Trace reader
# ============================================================================
class Retire:
    def __init__(self, slot, code, model_code):
        self.slot = slot
        self.code = code
        self.model_code = model_code
        self.words = None
        self.blocks = {}


def read_trace(path):
    retires = []
    declared = []
    with open(path) as trace:
        lines = iter(trace)
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "declare" and len(fields) == 2:
                declared.append(int(fields[1]))
            elif fields[0] == "retire" and len(fields) == 4:
                record = Retire(int(fields[1]), int(fields[2]), int(fields[3]))
                for line in lines:
                    fields = line.split()
                    if fields[0] == "desc":
                        record.words = [int(word, 16) for word in fields[1:9]]
                    elif fields[0] in ("x", "p", "y"):
                        count = int(fields[1])
                        record.blocks[fields[0]] = b"".join(
                            bytes.fromhex(next(lines).strip()) for _ in range(count)
                        )
                    elif fields[0] == "entry":
                        continue
                    elif fields[0] == "endretire":
                        break
                    else:
                        raise ValueError(f"unexpected trace line: {line.strip()}")
                retires.append(record)
            else:
                raise ValueError(f"unexpected trace line: {line.strip()}")
    return retires, declared


# ============================================================================
# Descriptor fields
# ============================================================================
def bits_of(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def decode_desc(words):
    w = words
    offset = bits_of(w[0], 14, 18)
    d = {
        "opcode": bits_of(w[0], 0, 4),
        "in_fmt": bits_of(w[0], 4, 2),
        "out_fmt": bits_of(w[0], 6, 2),
        "policy": bits_of(w[0], 8, 1),
        "causal": bits_of(w[0], 11, 1),
        "offset": offset - (1 << 18) if offset >> 17 else offset,
        "rows": bits_of(w[1], 0, 17),
        "len": bits_of(w[2], 0, 17),
        "scale": np.array([w[6]], dtype=np.uint32).view(np.float32).astype(np.float64)[0],
        "eps": np.array([w[7]], dtype=np.uint32).view(np.float32).astype(np.float64)[0],
    }
    d["in_bytes"] = FORMATS[d["in_fmt"]].nbytes
    d["out_bytes"] = FORMATS[d["out_fmt"]].nbytes
    d["x_row_beats"] = -(-d["len"] * d["in_bytes"] // 32)
    d["y_row_beats"] = -(-d["len"] * d["out_bytes"] // 32)
    d["p_beats"] = -(-d["len"] // LANES)
    return d


def rows_of(block, rows, row_beats, length, nbytes):
    """Rows of a block of row_beats beats each, cut to length elements."""
    data = np.frombuffer(block, dtype=np.uint8).reshape(rows, row_beats * 32)
    return data[:, : length * nbytes].copy()


def kept_lengths(d):
    rows = np.arange(d["rows"], dtype=np.int64)
    if d["opcode"] == OP_SOFTMAX and d["causal"]:
        return np.clip(rows + d["offset"] + 1, 0, d["len"])
    return np.full(d["rows"], d["len"], dtype=np.int64)


# ============================================================================
# Exact results and bounds
# ============================================================================
def softmax_reference(d, x, kept):
    """y*, the bound, the elements that must be zero and the NaN rows."""
    policy_zero = d["policy"] == POLICY_ZERO
    with np.errstate(invalid="ignore", over="ignore"):
        t = x * d["scale"]
    nan_class = kept & (np.isnan(x) | (t == np.inf))
    finite = kept & ~nan_class & np.isfinite(t)
    nan_rows = np.zeros(d["rows"], dtype=bool) if policy_zero else nan_class.any(axis=1)

    t_finite = np.where(finite, t, -np.inf)
    t_max = t_finite.max(axis=1, keepdims=True)
    t_max = np.where(np.isfinite(t_max), t_max, 0.0)
    with np.errstate(under="ignore", invalid="ignore"):
        weight = np.where(finite, np.exp2(t_finite - t_max), 0.0)
    total = weight.sum(axis=1, keepdims=True)
    with np.errstate(invalid="ignore", divide="ignore"):
        y_exact = np.where(finite & (total > 0), weight / np.where(total > 0, total, 1.0), 0.0)
    t_big = np.where(finite, np.abs(t), 0.0).max(axis=1, keepdims=True)
    spread = np.where(finite, np.abs(t), 0.0) + t_big
    fmt = FORMATS[d["out_fmt"]]
    with np.errstate(over="ignore"):
        growth = np.expm1(2 * U * spread * math.log(2))
    with np.errstate(invalid="ignore"):
        relative = np.where(y_exact > 0, y_exact * (16 * U + growth), 0.0)
    bound = fmt.ulp(y_exact) / 2 + relative + 2.0**-60
    zero = ~finite
    return y_exact, bound, zero, nan_rows


def zero_times_inf(a, b):
    """Product in which zero times infinity is zero and a NaN stays NaN."""
    with np.errstate(invalid="ignore"):
        product = a * b
    zero_inf = ((a == 0) & np.isinf(b)) | (np.isinf(a) & (b == 0))
    return np.where(zero_inf, 0.0, product)


def norm_inputs(d, x):
    policy_zero = d["policy"] == POLICY_ZERO
    nan_class = np.isnan(x) | np.isinf(x)
    nan_rows = np.zeros(d["rows"], dtype=bool) if policy_zero else nan_class.any(axis=1)
    x = np.where(nan_class, 0.0, x)
    return x, nan_rows


def layernorm_reference(d, x, gamma, beta):
    x, nan_rows = norm_inputs(d, x)
    eps = d["eps"]
    mean = x.mean(axis=1, keepdims=True)
    var = ((x - mean) ** 2).mean(axis=1, keepdims=True)
    deviation = x - x[:, :1]
    spread = np.abs(deviation).max(axis=1, keepdims=True)
    second = (deviation**2).mean(axis=1, keepdims=True)
    denominator = var + eps
    fmt = FORMATS[d["out_fmt"]]
    with np.errstate(divide="ignore", invalid="ignore", over="ignore"):
        r = 1.0 / np.sqrt(denominator)
        centred = x - mean
        scaled = np.where(centred == 0, 0.0, centred * r)
        y_exact = zero_times_inf(scaled, gamma) + beta
        grow = 16 * U * (np.abs(centred) + np.abs(mean) + spread) * (1 + second / denominator)
        bound = np.abs(gamma) * r * grow + 4 * U * np.abs(beta)
    # With var + eps zero every x equals the mean, and y is beta rounded
    flat = np.broadcast_to(denominator == 0, y_exact.shape)
    bound = np.where(flat, 4 * U * np.abs(beta) + np.zeros_like(y_exact), bound)
    bound = fmt.ulp(y_exact) / 2 + bound
    return y_exact, bound, nan_rows


def rmsnorm_reference(d, x, gamma):
    x, nan_rows = norm_inputs(d, x)
    eps = d["eps"]
    fmt = FORMATS[d["out_fmt"]]
    with np.errstate(divide="ignore", invalid="ignore", over="ignore"):
        r = 1.0 / np.sqrt((x * x).mean(axis=1, keepdims=True) + eps)
        scaled = np.where(x == 0, 0.0, x * r)
        y_exact = zero_times_inf(scaled, gamma)
        bound = np.where(x == 0, 0.0, 16 * U * np.abs(x * gamma) * r)
    bound = fmt.ulp(y_exact) / 2 + bound
    return y_exact, bound, nan_rows


# ============================================================================
# Command check
# ============================================================================
def saturates(fmt, y_exact):
    """Whether y* rounds above the largest finite value, with a margin either
    way for float64 error near the threshold."""
    threshold = fmt.max_value + fmt.max_ulp / 2
    magnitude = np.abs(y_exact)
    above = magnitude > threshold * (1 + 2.0**-40)
    near = np.abs(magnitude - threshold) <= threshold * 2.0**-40
    return above, near


def check_command(record):
    d = decode_desc(record.words)
    problems = []
    rows = d["rows"]
    length = d["len"]
    in_fmt = FORMATS[d["in_fmt"]]
    out_fmt = FORMATS[d["out_fmt"]]

    # inputs after the decode and flush
    raw_x = rows_of(record.blocks["x"], rows, d["x_row_beats"], length, in_fmt.nbytes)
    x, _ = decode_values(raw_x.tobytes(), d["in_fmt"], d["in_fmt"] != FMT_E4M3)
    x = x.reshape(rows, length)
    raw_y = rows_of(record.blocks["y"], rows, d["y_row_beats"], length, out_fmt.nbytes)
    y, y_bits = decode_values(raw_y.tobytes(), d["out_fmt"], False)
    y = y.reshape(rows, length)
    y_bits = y_bits.reshape(rows, length)
    kept_len = kept_lengths(d)
    kept = np.arange(length)[None, :] < kept_len[:, None]

    if d["opcode"] == OP_SOFTMAX:
        y_exact, bound, zero, nan_rows = softmax_reference(d, x, kept)
    else:
        params = np.frombuffer(record.blocks["p"], dtype=np.uint8)
        gamma, _ = decode_values(params[: 2 * length].tobytes(), FMT_BF16, True)
        beta = np.zeros(length)
        if d["opcode"] == OP_LAYERNORM:
            start = d["p_beats"] * 32
            beta, _ = decode_values(params[start : start + 2 * length].tobytes(), FMT_BF16, True)
            y_exact, bound, nan_rows = layernorm_reference(d, x, gamma[None, :], beta[None, :])
        else:
            y_exact, bound, nan_rows = rmsnorm_reference(d, x, gamma[None, :])
        zero = np.zeros((rows, length), dtype=bool)

    # NaN rows and the elements that must be zero
    nan_mask = nan_rows[:, None] & kept
    not_nan = nan_mask & ~np.isnan(y)
    for row, col in list(zip(*np.nonzero(not_nan)))[:MAX_PROBLEMS]:
        problems.append(f"row {row} element {col}: NaN row, seen {y[row, col]!r}")
    must_zero = (~kept | zero) & ~nan_mask
    not_zero = must_zero & (y_bits != 0)
    for row, col in list(zip(*np.nonzero(not_zero)))[:MAX_PROBLEMS]:
        problems.append(
            f"row {row} element {col}: expected +0, seen bits {int(y_bits[row, col]):#x}"
        )

    # bounded elements
    checked = ~nan_mask & ~must_zero
    result_nan = np.isnan(y_exact)
    bad = checked & result_nan & ~np.isnan(y)
    checked &= ~result_nan
    above, near = saturates(out_fmt, y_exact)
    with np.errstate(invalid="ignore", over="ignore"):
        error = np.abs(y - y_exact)
        within = error <= bound
    at_max = np.abs(y) == out_fmt.max_value
    same_sign = np.signbit(y) == np.signbit(y_exact)
    saturated_ok = (above | near) & at_max & same_sign
    bad |= checked & (np.isnan(y) | np.isinf(y))
    bad |= checked & ~(np.isnan(y) | np.isinf(y)) & ~(within | saturated_ok)
    bad |= checked & above & ~saturated_ok
    for row, col in list(zip(*np.nonzero(bad)))[: max(0, MAX_PROBLEMS - len(problems))]:
        problems.append(
            f"row {row} element {col}: y {y[row, col]!r} bits {int(y_bits[row, col]):#x}, "
            f"exact {y_exact[row, col]!r}, bound {bound[row, col]!r}"
        )
    count = int(np.count_nonzero(bad | not_nan | not_zero))
    # Share of the arithmetic margin, the bound less its output rounding, used
    half_ulp = out_fmt.ulp(y_exact) / 2
    with np.errstate(invalid="ignore"):
        margin = bound - half_ulp
        measured = checked & within & np.isfinite(error) & np.isfinite(bound) & (margin > 0)
    excess = np.maximum(error[measured] - half_ulp[measured], 0.0) / margin[measured]
    worst = float(excess.max()) if excess.size else 0.0
    return problems, count, int(np.count_nonzero(checked | nan_mask | must_zero)), worst


def main():
    parser = argparse.ArgumentParser(description="Check vector unit results of a trace.")
    parser.add_argument("trace")
    args = parser.parse_args()

    retires, declared = read_trace(args.trace)
    passed = failed = skipped = 0
    elements = 0
    worst = 0.0
    for record in retires:
        if record.words is None or record.code != 0 or record.model_code != 0:
            skipped += 1
            continue
        if "y" not in record.blocks:
            skipped += 1
            continue
        problems, count, checked, ratio = check_command(record)
        elements += checked
        worst = max(worst, ratio)
        if problems:
            failed += 1
            d = decode_desc(record.words)
            print(
                f"FAIL slot {record.slot} {OP_NAMES.get(d['opcode'], d['opcode'])} "
                f"{FMT_NAMES[d['in_fmt']]} to {FMT_NAMES[d['out_fmt']]} "
                f"R {d['rows']} L {d['len']}: {count} elements"
            )
            for problem in problems:
                print(f"  {problem}")
        else:
            passed += 1

    print(
        f"{passed} passed, {failed} failed, {skipped} skipped, {elements} elements, "
        f"worst error {worst:.2f} of its margin"
    )
    problem = None
    if not declared:
        problem = "the trace declares no checked commands"
    elif len(declared) > 1:
        problem = f"the trace holds {len(declared)} declarations"
    elif passed + failed < declared[0]:
        problem = f"{passed + failed} commands checked, {declared[0]} declared"
    if problem:
        print(f"FAIL {problem}")
    return 1 if failed or problem else 0


if __name__ == "__main__":
    sys.exit(main())
