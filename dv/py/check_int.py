#!/usr/bin/env python3
# ============================================================================
# check_int.py : independent NumPy check of integer commands
# ============================================================================
import argparse
import sys

import numpy as np

SPAD_BYTES = 65536 * 32
OP_GEMM = 1
OP_CONV = 2
IN_I8_I8 = 0
IN_I8_I4 = 1
OUT_I8 = 0


# ============================================================================
# Trace reader
# ============================================================================
class Exec:
    def __init__(self, slot, dim):
        self.slot = slot
        self.dim = dim
        self.words = []
        self.regions = {}
        self.code = None


class Retire:
    def __init__(self, slot, code):
        self.slot = slot
        self.code = code
        self.region = None


class Declare:
    def __init__(self, int_commands, fp8_commands):
        self.int_commands = int_commands
        self.fp8_commands = fp8_commands


def read_region(lines, header):
    _, name, lo, hi = header.split()
    lo = int(lo)
    hi = int(hi)
    data = bytearray()
    for _ in range(hi - lo):
        data += bytes.fromhex(next(lines).strip())
    return name, lo, hi, bytes(data)


def read_trace(path):
    events = []
    with open(path) as trace:
        lines = iter(trace)
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "exec":
                record = Exec(int(fields[1]), int(fields[2]))
                for line in lines:
                    fields = line.split()
                    if fields[0] == "desc":
                        record.words = [int(word, 16) for word in fields[1:9]]
                    elif fields[0] == "region":
                        name, lo, hi, data = read_region(lines, line)
                        record.regions[name] = (lo, hi, data)
                    elif fields[0] == "code":
                        record.code = int(fields[1])
                    elif fields[0] == "endexec":
                        break
                events.append(record)
            elif fields[0] == "retire":
                record = Retire(int(fields[1]), int(fields[2]))
                for line in lines:
                    if line.startswith("region"):
                        record.region = read_region(lines, line)
                    elif line.startswith("endretire"):
                        break
                events.append(record)
            elif fields[0] == "declare" and len(fields) == 3:
                events.append(Declare(int(fields[1]), int(fields[2])))
            else:
                raise ValueError(f"unexpected trace line: {line.strip()}")
    return events


# ============================================================================
# Descriptor fields
# ============================================================================
def bits(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def decode(words):
    w = words
    fields = {
        "opcode": bits(w[0], 0, 4),
        "in_fmt": bits(w[0], 4, 2),
        "out_fmt": bits(w[0], 6, 2),
        "clamp_lo_en": bits(w[0], 11, 1),
        "clamp_hi_en": bits(w[0], 12, 1),
        "c_stride": bits(w[0], 16, 12),
        "m": bits(w[1], 0, 13),
        "conv_stride": bits(w[1], 13, 3),
        "n": bits(w[1], 16, 13),
        "dilation": bits(w[1], 29, 3),
        "k": bits(w[2], 0, 17),
        "ch": bits(w[2], 0, 13),
        "ow": bits(w[2], 16, 13),
        "height": bits(w[3], 0, 13),
        "pad_top": bits(w[3], 13, 3),
        "width": bits(w[3], 16, 13),
        "pad_left": bits(w[3], 29, 3),
        "a_base": bits(w[4], 0, 16),
        "b_base": bits(w[4], 16, 16),
        "c_base": bits(w[5], 0, 16),
        "p_base": bits(w[5], 16, 16),
        "a_stride": bits(w[6], 0, 12),
        "kh": bits(w[6], 12, 3),
        "b_stride": bits(w[6], 16, 12),
        "kw": bits(w[6], 28, 3),
        "clamp_lo": signed(bits(w[7], 0, 16), 16),
        "clamp_hi": signed(bits(w[7], 16, 16), 16),
    }
    if fields["opcode"] == OP_CONV:
        fields["k"] = fields["kh"] * fields["kw"] * fields["ch"]
    return fields


# ============================================================================
# Reference computation
# ============================================================================
def operand_a(d, memory):
    m_count = d["m"]
    if d["opcode"] == OP_GEMM:
        rows = 32 * (d["a_base"] + np.arange(m_count, dtype=np.int64) * d["a_stride"])
        index = rows[:, None] + np.arange(d["k"], dtype=np.int64)[None, :]
        return memory[index].view(np.int8).astype(np.int64)

    channels = d["ch"]
    a = np.zeros((m_count, d["k"]), dtype=np.int64)
    pixel = np.arange(m_count, dtype=np.int64)
    out_y = pixel // d["ow"]
    out_x = pixel % d["ow"]
    for kh in range(d["kh"]):
        for kw in range(d["kw"]):
            y = out_y * d["conv_stride"] - d["pad_top"] + kh * d["dilation"]
            x = out_x * d["conv_stride"] - d["pad_left"] + kw * d["dilation"]
            inside = (y >= 0) & (y < d["height"]) & (x >= 0) & (x < d["width"])
            start = 32 * (d["a_base"] + (y * d["width"] + x) * d["a_stride"])
            start = np.where(inside, start, 0)
            index = start[:, None] + np.arange(channels, dtype=np.int64)[None, :]
            values = memory[index].view(np.int8).astype(np.int64)
            column = (kh * d["kw"] + kw) * channels
            a[:, column : column + channels] = np.where(inside[:, None], values, 0)
    return a


def operand_b(d, memory):
    rows = 32 * (d["b_base"] + np.arange(d["k"], dtype=np.int64) * d["b_stride"])
    columns = np.arange(d["n"], dtype=np.int64)
    if d["in_fmt"] == IN_I8_I4:
        packed = memory[rows[:, None] + (columns // 2)[None, :]].astype(np.int64)
        nibble = (packed >> (4 * (columns & 1))[None, :]) & 0xF
        return np.where(nibble >= 8, nibble - 16, nibble)
    return memory[rows[:, None] + columns[None, :]].view(np.int8).astype(np.int64)


def parameters(d, memory):
    start = 32 * d["p_base"] + 8 * np.arange(d["n"], dtype=np.int64)
    record = memory[start[:, None] + np.arange(8, dtype=np.int64)[None, :]]
    bias = record[:, 0:4].copy().view("<i4").reshape(-1).astype(np.int64)
    scale = record[:, 4:6].copy().view("<i2").reshape(-1).astype(np.int64)
    shift = (record[:, 6] & 0x3F).astype(np.int64)
    return bias, scale, shift


def shift_round_even(value, shift):
    floor = value >> shift
    remainder = value - (floor << shift)
    half = np.where(shift > 0, np.int64(1) << np.maximum(shift - 1, 0), 0)
    up = (shift > 0) & ((remainder > half) | ((remainder == half) & ((floor & 1) == 1)))
    return floor + up.astype(np.int64)


def expected_int8(d, memory):
    acc = operand_a(d, memory) @ operand_b(d, memory)
    bias, scale, shift = parameters(d, memory)
    product = (acc + bias[None, :]) * scale[None, :]
    if np.abs(product).max(initial=0) >= 1 << 62:
        raise OverflowError("product exceeds the int64 range")
    result = shift_round_even(product, np.broadcast_to(shift[None, :], product.shape))
    if d["clamp_lo_en"]:
        result = np.maximum(result, d["clamp_lo"])
    if d["clamp_hi_en"]:
        result = np.minimum(result, d["clamp_hi"])
    return np.clip(result, -128, 127)


# ============================================================================
# Comparison
# ============================================================================
def check_command(record, retire):
    d = decode(record.words)
    memory = np.zeros(SPAD_BYTES, dtype=np.uint8)
    for name in ("A", "B", "P"):
        lo, _, data = record.regions[name]
        memory[32 * lo : 32 * lo + len(data)] = np.frombuffer(data, dtype=np.uint8)
    expected = expected_int8(d, memory).astype(np.int8).view(np.uint8)

    c_lo, c_hi, before = record.regions["C"]
    _, seen_lo, seen_hi, seen = retire.region
    if (seen_lo, seen_hi) != (c_lo, c_hi):
        return [f"C region [{seen_lo}, {seen_hi}) differs from [{c_lo}, {c_hi})"]
    seen = np.frombuffer(seen, dtype=np.uint8)
    unchanged = np.frombuffer(before, dtype=np.uint8).copy()

    rows = 32 * (d["c_base"] - c_lo + np.arange(d["m"], dtype=np.int64) * d["c_stride"])
    index = rows[:, None] + np.arange(d["n"], dtype=np.int64)[None, :]
    problems = []
    wrong = np.argwhere(seen[index] != expected)
    for m, n in wrong[:8]:
        problems.append(f"C({m},{n}) expected {expected[m, n]:#04x} seen {seen[index[m, n]]:#04x}")
    if len(wrong) > 8:
        problems.append(f"{len(wrong)} elements differ")

    return problems + stray_writes(seen, unchanged, index, c_lo)


def stray_writes(seen, unchanged, index, c_lo):
    """Describes up to four bytes of the C region written outside the elements."""
    unchanged[index] = seen[index]
    problems = []
    for offset in np.flatnonzero(seen != unchanged)[:4]:
        problems.append(
            f"byte {offset % 32} of beat {c_lo + offset // 32:#06x} outside the elements "
            f"changed from {unchanged[offset]:#04x} to {seen[offset]:#04x}"
        )
    return problems


def retired_commands(path, tally):
    """Yields each executed command of a trace with its retirement, in order.

    A slot executed again before it retired adds one to tally["skipped"], and
    tally["unretired"] is left holding the commands that never retired. The
    test's declarations are collected in tally["declared"].
    """
    pending = {}
    tally["declared"] = []
    for event in read_trace(path):
        if isinstance(event, Declare):
            tally["declared"].append(event)
            continue
        if isinstance(event, Exec):
            if event.slot in pending:
                tally["skipped"] += 1
            pending[event.slot] = event
            continue
        record = pending.pop(event.slot, None)
        if record is not None:
            yield record, event
    tally["unretired"] = len(pending)


def declaration_problem(tally, checked, field):
    """Compares the commands checked with the count the test declared.

    Returns None when the trace holds exactly one declaration and the checker
    found at least the declared number of commands, else the reason.
    """
    declared = tally["declared"]
    if not declared:
        return "the trace declares no checked commands"
    if len(declared) > 1:
        return f"the trace holds {len(declared)} declarations"
    wanted = getattr(declared[0], field)
    if checked < wanted:
        return f"{checked} commands checked, {wanted} declared"
    return None


def main():
    parser = argparse.ArgumentParser(description="Check integer commands of a model trace.")
    parser.add_argument("trace")
    args = parser.parse_args()

    passed = failed = 0
    tally = {"skipped": 0}
    for record, event in retired_commands(args.trace, tally):
        d = decode(record.words)

        # integer inputs, INT8 output, retired OK by the model and the engine
        if (
            record.code != 0
            or event.code not in (-1, 0)
            or d["in_fmt"] not in (IN_I8_I8, IN_I8_I4)
            or d["out_fmt"] != OUT_I8
        ):
            tally["skipped"] += 1
            continue
        problems = check_command(record, event)
        if problems:
            failed += 1
            kind = "GEMM" if d["opcode"] == OP_GEMM else "CONV"
            print(f"FAIL slot {record.slot} {kind} M {d['m']} N {d['n']} K {d['k']}")
            for problem in problems:
                print(f"  {problem}")
        else:
            passed += 1

    skipped = tally["skipped"] + tally["unretired"]
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    problem = declaration_problem(tally, passed + failed, "int_commands")
    if problem:
        print(f"FAIL {problem}")
    return 1 if failed or problem else 0


if __name__ == "__main__":
    sys.exit(main())
