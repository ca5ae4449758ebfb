#!/usr/bin/env python3
import argparse
import ctypes
import os
import subprocess
import sys
import time
from fractions import Fraction

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
SOURCES = [os.path.join(MODEL_DIR, "emb_num.c"), os.path.join(MODEL_DIR, "emb_num.h")]
CFLAGS = ["-O2", "-ffp-contract=off", "-fPIC", "-shared", "-Wall", "-Wextra", "-Werror"]

OP_ADD = 0
OP_MUL = 1
OP_MAX = 2
OP_F16_TO_F32 = 3
OP_BF16_TO_F32 = 4
OP_F32_TO_F16 = 5
OP_F32_TO_BF16 = 6
OP_DEQUANT = 7
OP_RECIP = 8
OP_RSQRT = 9

POOL_SUM = 0
POOL_WSUM = 1
POOL_MEAN = 2
POOL_MAX = 3

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00
BF16_QNAN = 0x7FC0

# Every 32-bit n where double division cast to float rounds twice and misses
# the correctly rounded 1/n, from an exhaustive run over all n.
DOUBLE_ROUNDED_RECIP = [
    846731599, 939524103, 943201287, 1614112203, 1693463198, 1745032969,
    1879048206, 1886402574, 2004436223, 3228224406, 3386926396, 3394919015,
    3490065938, 3758096412, 3772805148, 4008872446, 4026531855,
]


# Checks that fail for a reason outside the model, by name prefix. They are
# printed as KNOWN and do not fail the run.
KNOWN_ISSUES = {}


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.known = 0

    def record(self, name, ok, detail):
        reason = next((text for prefix, text in KNOWN_ISSUES.items() if name.startswith(prefix)), None)
        if ok:
            self.passed += 1
            print(f"PASS {name}: {detail}", flush=True)
        elif reason:
            self.known += 1
            print(f"KNOWN {name}: {detail} (known issue: {reason})", flush=True)
        else:
            self.failed += 1
            print(f"FAIL {name}: {detail}", flush=True)


# LIBRARY
def build_library(build_dir):
    library = os.path.join(build_dir, "libemb_num.so")
    newest = max(os.path.getmtime(path) for path in SOURCES)
    if os.path.exists(library) and os.path.getmtime(library) >= newest:
        return library
    os.makedirs(build_dir, exist_ok=True)
    compiler = os.environ.get("CC", "cc")
    subprocess.run([compiler, *CFLAGS, SOURCES[0], "-o", library], check=True)
    return library


def load_library(path):
    lib = ctypes.CDLL(os.path.abspath(path))
    words = ctypes.POINTER(ctypes.c_uint32)
    lib.emb_num_array.argtypes = [ctypes.c_uint32, words, words, words, words, ctypes.c_uint64]
    lib.emb_num_array.restype = None
    lib.emb_pool.argtypes = [
        ctypes.c_uint32, words, words, ctypes.POINTER(ctypes.c_uint8),
        ctypes.c_uint32, ctypes.c_uint32, words,
    ]
    lib.emb_pool.restype = ctypes.c_int
    lib.emb_row_to_f32.argtypes = [
        ctypes.POINTER(ctypes.c_uint8), ctypes.c_uint32, ctypes.c_uint32, ctypes.c_uint32, words,
    ]
    lib.emb_row_to_f32.restype = None
    lib.emb_rsqrt_seed.argtypes = [ctypes.c_uint32]
    lib.emb_rsqrt_seed.restype = ctypes.c_uint32
    return lib


class Model:
    def __init__(self, lib, np):
        self.lib = lib
        self.np = np

    def pointer(self, array, kind=ctypes.c_uint32):
        if array is None:
            return None
        return array.ctypes.data_as(ctypes.POINTER(kind))

    def op(self, code, a, b=None, c=None):
        np = self.np
        a = np.ascontiguousarray(a, dtype=np.uint32)
        b = None if b is None else np.ascontiguousarray(b, dtype=np.uint32)
        c = None if c is None else np.ascontiguousarray(c, dtype=np.uint32)
        out = np.empty_like(a)
        self.lib.emb_num_array(code, self.pointer(a), self.pointer(b), self.pointer(c),
                               self.pointer(out), a.size)
        return out

    def pool(self, mode, rows, weights, zero):
        np = self.np
        count, dim = rows.shape
        rows = np.ascontiguousarray(rows, dtype=np.uint32)
        weights = np.ascontiguousarray(weights, dtype=np.uint32)
        zero = np.ascontiguousarray(zero, dtype=np.uint8)
        out = np.empty(dim, dtype=np.uint32)
        empty = self.lib.emb_pool(mode, self.pointer(rows), self.pointer(weights),
                                  self.pointer(zero, ctypes.c_uint8), count, dim, self.pointer(out))
        return out, empty

    def row(self, data, fmt, layout, dim):
        np = self.np
        data = np.ascontiguousarray(data, dtype=np.uint8)
        out = np.empty(dim, dtype=np.uint32)
        self.lib.emb_row_to_f32(self.pointer(data, ctypes.c_uint8), fmt, layout, dim, self.pointer(out))
        return out


# COMPARISON
def canonical32(np, bits):
    bits = np.asarray(bits, dtype=np.uint32)
    nan = (bits & 0x7FFFFFFF) > 0x7F800000
    return np.where(nan, np.uint32(F32_QNAN), bits).astype(np.uint32)


def canonical16(np, bits, qnan):
    bits = np.asarray(bits, dtype=np.uint16)
    exponent_mask = 0x7C00 if qnan == F16_QNAN else 0x7F80
    nan = ((bits & exponent_mask) == exponent_mask) & ((bits & (0x7FFF & ~exponent_mask)) != 0)
    return np.where(nan, np.uint16(qnan), bits).astype(np.uint16)


def compare(results, np, name, got, want, inputs, unit):
    got = np.asarray(got)
    want = np.asarray(want)
    bad = np.flatnonzero(got != want)
    if bad.size == 0:
        results.record(name, True, f"{got.size} {unit} bit-exact")
        return
    first = bad[0]
    shown = " ".join(f"{label}=0x{int(values[first]):08X}" for label, values in inputs)
    results.record(name, False,
                   f"{bad.size} of {got.size} {unit} differ, first {shown} "
                   f"model=0x{int(got[first]):08X} numpy=0x{int(want[first]):08X}")


def f32_bits(np, values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


# VALUE SETS
def special_f32(np):
    values = [
        0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
        0x7F800001, 0x7FBFFFFF, 0xFFFFFFFF, 0x7FFFFFFF,
        0x00000001, 0x80000001, 0x00000002, 0x007FFFFF, 0x807FFFFF, 0x00400000,
        0x00800000, 0x80800000, 0x00800001, 0x01000000,
        0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE, 0x7F000000, 0xFF000000,
        0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0xBF7FFFFF, 0x33800000,
        0x33800001, 0xB3800000, 0x34000000, 0x3FC00000, 0x40000000, 0x4B800000,
        0x4B7FFFFF, 0x477FE000, 0x477FF000, 0x7E800000, 0x00FFFFFF, 0x3F000000,
    ]
    return np.array(values, dtype=np.uint32)


def special_grid(np):
    values = special_f32(np)
    a, b = np.meshgrid(values, values, indexing="ij")
    return a.ravel(), b.ravel()


def close_pairs(np, rng, count, spread):
    a = rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32)
    exponent = ((a >> 23) & 0xFF).astype(np.int64)
    other = np.clip(exponent + rng.integers(-spread, spread + 1, count), 0, 254)
    sign = rng.integers(0, 2, count, dtype=np.uint32) << 31
    mantissa = rng.integers(0, 1 << 23, count, dtype=np.uint32)
    b = sign | (other.astype(np.uint32) << 23) | mantissa
    a = np.where(((a >> 23) & 0xFF) == 0xFF, a & 0x807FFFFF, a).astype(np.uint32)
    return a, b.astype(np.uint32)


def tie_pairs(np, rng, count):
    exponent = rng.integers(25, 254, count, dtype=np.uint32)
    a = (rng.integers(0, 2, count, dtype=np.uint32) << 31) | (exponent << 23) | \
        rng.integers(0, 1 << 23, count, dtype=np.uint32)
    # half an ulp of a, or one and a half
    wide = rng.integers(0, 2, count, dtype=np.uint32)
    b = (rng.integers(0, 2, count, dtype=np.uint32) << 31) | ((exponent - 24 + wide) << 23) | (wide * 0x400000)
    return a.astype(np.uint32), b.astype(np.uint32)


def subnormal_pairs(np, rng, count):
    exponent_a = rng.integers(0, 3, count, dtype=np.uint32)
    exponent_b = rng.integers(0, 3, count, dtype=np.uint32)
    sign_a = rng.integers(0, 2, count, dtype=np.uint32) << 31
    sign_b = rng.integers(0, 2, count, dtype=np.uint32) << 31
    a = sign_a | (exponent_a << 23) | rng.integers(0, 1 << 23, count, dtype=np.uint32)
    b = sign_b | (exponent_b << 23) | rng.integers(0, 1 << 23, count, dtype=np.uint32)
    return a.astype(np.uint32), b.astype(np.uint32)


def product_range_pairs(np, rng, count, low, high):
    total = rng.integers(low, high + 1, count)
    exponent_a = rng.integers(np.maximum(1, total - 253), np.minimum(254, total - 1) + 1)
    exponent_b = total - exponent_a
    a = (rng.integers(0, 2, count, dtype=np.uint32) << 31) | (exponent_a.astype(np.uint32) << 23) | \
        rng.integers(0, 1 << 23, count, dtype=np.uint32)
    b = (rng.integers(0, 2, count, dtype=np.uint32) << 31) | (exponent_b.astype(np.uint32) << 23) | \
        rng.integers(0, 1 << 23, count, dtype=np.uint32)
    return a.astype(np.uint32), b.astype(np.uint32)


def short_mantissa_pairs(np, rng, count):
    # 13-bit significands give 25- and 26-bit products, many of them exact ties
    def short(size):
        mantissa = rng.integers(0, 1 << 12, size, dtype=np.uint32) << 11
        exponent = rng.integers(64, 190, size, dtype=np.uint32)
        return (rng.integers(0, 2, size, dtype=np.uint32) << 31) | (exponent << 23) | mantissa
    return short(count).astype(np.uint32), short(count).astype(np.uint32)


def random_bits(np, rng, count):
    return rng.integers(0, 2**32, count, dtype=np.uint64).astype(np.uint32)


# CONVERSIONS
def check_conversions(results, np, ml_dtypes, model, rng):
    codes = np.arange(65536, dtype=np.uint32)
    half = codes.astype(np.uint16)

    want = canonical32(np, half.view(np.float16).astype(np.float32).view(np.uint32))
    compare(results, np, "convert.f16_to_f32.all", model.op(OP_F16_TO_F32, codes), want,
            [("h", codes)], "codes")

    want = canonical32(np, half.view(ml_dtypes.bfloat16).astype(np.float32).view(np.uint32))
    compare(results, np, "convert.bf16_to_f32.all", model.op(OP_BF16_TO_F32, codes), want,
            [("h", codes)], "codes")

    for name, op, dtype, qnan, finite_top, overflow_mid in (
        ("f16", OP_F32_TO_F16, np.float16, F16_QNAN, 0x7BFF, 65520.0),
        ("bf16", OP_F32_TO_BF16, ml_dtypes.bfloat16, BF16_QNAN, 0x7F7F, float.fromhex("0x1.ffp127")),
    ):
        finite = np.arange(finite_top + 1, dtype=np.uint16)
        low = finite.view(dtype).astype(np.float64)
        high = np.append(low[1:], overflow_mid * 2 - low[-1])
        midpoint = f32_bits(np, ((low + high) / 2).astype(np.float32))
        assert np.all(midpoint.view(np.float32).astype(np.float64) == (low + high) / 2)
        edges = np.concatenate([
            midpoint, midpoint + 1, midpoint - 1,
            f32_bits(np, low.astype(np.float32)),
        ])
        edges = np.concatenate([edges, edges | np.uint32(0x80000000), special_f32(np)])
        sets = [
            ("edges", edges.astype(np.uint32)),
            ("random", random_bits(np, rng, 1_000_000)),
        ]
        for label, inputs in sets:
            with np.errstate(all="ignore"):
                want = canonical16(np, inputs.view(np.float32).astype(dtype).view(np.uint16), qnan)
            got = model.op(op, inputs).astype(np.uint16)
            compare(results, np, f"convert.f32_to_{name}.{label}", got, want, [("f", inputs)], "values")


# ARITHMETIC
def max_reference(np, a, b):
    x = a.view(np.float32)
    y = b.view(np.float32)
    with np.errstate(all="ignore"):
        greater = x > y
        less = x < y
    tie = np.where(np.signbit(x), b, a)
    result = np.where(greater, a, np.where(less, b, tie))
    nan = np.isnan(x) | np.isnan(y)
    return np.where(nan, np.uint32(F32_QNAN), result).astype(np.uint32)


def check_arithmetic(results, np, model, rng):
    grid = special_grid(np)
    operations = (
        ("add", OP_ADD, lambda x, y: x + y),
        ("mul", OP_MUL, lambda x, y: x * y),
    )
    for name, op, function in operations:
        sets = [
            ("specials", grid),
            ("random", (random_bits(np, rng, 1_000_000), random_bits(np, rng, 1_000_000))),
            ("subnormal", subnormal_pairs(np, rng, 300_000)),
        ]
        if name == "add":
            sets += [
                ("close", close_pairs(np, rng, 1_000_000, 26)),
                ("cancel", close_pairs(np, rng, 300_000, 1)),
                ("ties", tie_pairs(np, rng, 200_000)),
            ]
        else:
            sets += [
                ("underflow", product_range_pairs(np, rng, 500_000, 80, 135)),
                ("overflow", product_range_pairs(np, rng, 300_000, 250, 258)),
                ("ties", short_mantissa_pairs(np, rng, 300_000)),
            ]
        for label, (a, b) in sets:
            with np.errstate(all="ignore"):
                want = canonical32(np, f32_bits(np, function(a.view(np.float32), b.view(np.float32))))
            compare(results, np, f"{name}.{label}", model.op(op, a, b), want,
                    [("a", a), ("b", b)], "pairs")

    sets = [
        ("specials", grid),
        ("random", (random_bits(np, rng, 1_000_000), random_bits(np, rng, 1_000_000))),
        ("close", close_pairs(np, rng, 500_000, 1)),
        ("subnormal", subnormal_pairs(np, rng, 200_000)),
    ]
    for label, (a, b) in sets:
        compare(results, np, f"max.{label}", model.op(OP_MAX, a, b), max_reference(np, a, b),
                [("a", a), ("b", b)], "pairs")


# DEQUANTIZATION
def scale_values(np, rng, count):
    f16_codes = np.concatenate([
        rng.integers(0, 0x7C00, count, dtype=np.uint32),
        rng.integers(1, 0x400, count // 4, dtype=np.uint32),
    ])
    f16_codes = f16_codes | (rng.integers(0, 2, f16_codes.size, dtype=np.uint32) << 15)
    from_f16 = f32_bits(np, f16_codes.astype(np.uint16).view(np.float16).astype(np.float32))
    subnormal = rng.integers(1, 1 << 23, count // 2, dtype=np.uint32) | \
        (rng.integers(0, 2, count // 2, dtype=np.uint32) << 31)
    normal = random_bits(np, rng, count // 2)
    normal = np.where(((normal >> 23) & 0xFF) == 0xFF, normal & 0xBFFFFFFF, normal)
    return np.concatenate([from_f16, subnormal, normal, special_f32(np)]).astype(np.uint32)


def check_dequant(results, np, ml_dtypes, model, rng):
    scales = scale_values(np, rng, 800)
    biases = scale_values(np, rng, 800)
    pairs = 3000
    scale = rng.choice(scales, pairs)
    bias = rng.choice(biases, pairs)
    for name, codes in (("int8", 256), ("int4", 16)):
        q = np.tile(np.arange(codes, dtype=np.uint32), pairs)
        s = np.repeat(scale, codes)
        b = np.repeat(bias, codes)
        with np.errstate(all="ignore"):
            want = canonical32(np, f32_bits(np, s.view(np.float32) * q.astype(np.float32) + b.view(np.float32)))
        compare(results, np, f"dequant.{name}", model.op(OP_DEQUANT, q, s, b), want,
                [("q", q), ("scale", s), ("bias", b)], "codes")

    formats = ((0, 0, "fp32"), (1, 0, "fp16"), (2, 0, "bf16"), (3, 0, "int8.f16scale"),
               (3, 1, "int8.f32scale"), (4, 0, "int4.f16scale"), (4, 1, "int4.f32scale"))
    for fmt, layout, label in formats:
        bad = 0
        rows = 300
        first = ""
        for _ in range(rows):
            dim = int(rng.choice([4, 5, 7, 16, 33, 64, 127, 128, 1000, 1023, 1024]))
            with np.errstate(all="ignore"):
                data, want = quantized_row(np, ml_dtypes, rng, fmt, layout, dim, scales, biases)
            got = model.row(data, fmt, layout, dim)
            if np.any(got != want):
                bad += 1
                if not first:
                    k = int(np.flatnonzero(got != want)[0])
                    first = f", first dim {dim} element {k} model=0x{int(got[k]):08X} numpy=0x{int(want[k]):08X}"
        results.record(f"row.{label}", bad == 0, f"{bad} of {rows} rows differ{first}")


def quantized_row(np, ml_dtypes, rng, fmt, layout, dim, scales, biases):
    if fmt == 0:
        data = rng.integers(0, 256, 4 * dim, dtype=np.uint8)
        want = canonical32(np, data.view("<u4"))
        return data, want
    if fmt in (1, 2):
        data = rng.integers(0, 256, 2 * dim, dtype=np.uint8)
        dtype = np.float16 if fmt == 1 else ml_dtypes.bfloat16
        want = canonical32(np, data.view("<u2").view(dtype).astype(np.float32).view(np.uint32))
        return data, want

    code_bytes = dim if fmt == 3 else (dim + 1) // 2
    codes = rng.integers(0, 256, code_bytes, dtype=np.uint8)
    if layout == 0:
        scale_half = rng.integers(0, 0x10000, 2, dtype=np.uint32).astype("<u2")
        if rng.random() < 0.5:
            scale_half[0] = rng.integers(1, 0x400) | (rng.integers(0, 2) << 15)
        tail = scale_half.view(np.uint8)
        scale, bias = scale_half.view(np.float16).astype(np.float32)
    else:
        pair = np.array([rng.choice(scales), rng.choice(biases)], dtype="<u4")
        tail = pair.view(np.uint8)
        scale, bias = pair.view(np.float32)
    data = np.concatenate([codes, tail])

    if fmt == 3:
        q = codes.astype(np.float32)
    else:
        nibbles = np.empty(2 * code_bytes, dtype=np.uint8)
        nibbles[0::2] = codes & 0x0F
        nibbles[1::2] = codes >> 4
        q = nibbles[:dim].astype(np.float32)
    value = (np.float32(scale) * q).astype(np.float32) + np.float32(bias)
    return data, canonical32(np, f32_bits(np, value))


# POOLING
def pool_rows(np, rng, shape, mode):
    kind = rng.random(shape)
    magnitude = rng.integers(-30, 31, shape).astype(np.float64)
    values = (rng.standard_normal(shape) * np.exp2(magnitude)).astype(np.float32).view(np.uint32)
    specials = np.array([0x7FC00000, 0xFFC00001, 0x7F800001, 0x7F800000, 0xFF800000, 0x00000000,
                         0x80000000, 0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0xFF7FFFFF], dtype=np.uint32)
    special = rng.choice(specials, shape)
    threshold = 0.2 if mode == POOL_MAX else 0.02
    values = np.where(kind < threshold, special, values)
    if mode == POOL_MAX:
        signed_zero = rng.choice(np.array([0, 0x80000000], dtype=np.uint32), shape)
        values = np.where((kind > 0.5) & (kind < 0.7), signed_zero, values)
    return values.astype(np.uint32)


def pool_reference(np, mode, rows, weights, zero):
    x = np.where(zero[..., None], np.float32(0.0), rows.view(np.float32))
    if mode == POOL_WSUM:
        product = weights.view(np.float32)[..., None] * rows.view(np.float32)
        x = np.where(zero[..., None], np.float32(0.0), product)
    count = rows.shape[1]
    acc = x[:, 0].astype(np.float32)
    for index in range(1, count):
        if mode == POOL_MAX:
            acc = max_reference(np, f32_bits(np, acc), f32_bits(np, x[:, index])).view(np.float32)
        else:
            acc = (acc + x[:, index]).astype(np.float32)
    if mode == POOL_MEAN:
        acc = (acc * np.float32(1.0 / count)).astype(np.float32)
    return canonical32(np, f32_bits(np, acc))


def check_pooling(results, np, model, rng):
    names = {POOL_SUM: "sum", POOL_WSUM: "wsum", POOL_MEAN: "mean", POOL_MAX: "max"}
    for mode, name in names.items():
        bags = 0
        bad = 0
        first = ""
        for count in (0, 1, 2, 3, 5, 8, 17, 32, 64, 100, 257):
            group = 40
            dim = int(rng.integers(4, 65))
            rows = pool_rows(np, rng, (group, count, dim), mode)
            weights = pool_rows(np, rng, (group, count), POOL_SUM)
            zero = rng.random((group, count)) < 0.05
            if count == 0:
                want = np.zeros((group, dim), dtype=np.uint32)
            else:
                with np.errstate(all="ignore"):
                    want = pool_reference(np, mode, rows, weights, zero)
            for bag in range(group):
                got, empty = model.pool(mode, rows[bag].reshape(count, dim), weights[bag], zero[bag])
                bags += 1
                wrong = np.any(got != want[bag]) or bool(empty) != (count == 0)
                if wrong:
                    bad += 1
                    if not first:
                        k = int(np.argmax(got != want[bag]))
                        first = (f", first n {count} element {k} model=0x{int(got[k]):08X} "
                                 f"numpy=0x{int(want[bag][k]):08X} empty={empty}")
        results.record(f"pool.{name}", bad == 0, f"{bad} of {bags} bags differ{first}")


# RECIPROCAL
def exact_recip(np, n):
    n = n.astype(np.uint64)
    top = np.zeros(n.shape, dtype=np.uint64)
    rest = n.copy()
    for step in (16, 8, 4, 2, 1):
        move = rest >= (np.uint64(1) << np.uint64(step))
        top += np.where(move, np.uint64(step), np.uint64(0))
        rest = np.where(move, rest >> np.uint64(step), rest)
    dividend = np.uint64(1) << (top + np.uint64(25))
    quotient = dividend // n
    remainder = dividend % n
    mantissa = quotient >> np.uint64(1)
    guard = quotient & np.uint64(1)
    round_up = (guard == 1) & ((remainder != 0) | ((mantissa & np.uint64(1)) == 1))
    mantissa = mantissa + round_up.astype(np.uint64)
    value = np.ldexp(mantissa.astype(np.float64), -(top.astype(np.int64) + 24))
    return f32_bits(np, value.astype(np.float32))


def check_recip(results, np, model, rng):
    powers = np.array([1 << k for k in range(32)], dtype=np.uint64)
    n = np.concatenate([
        np.arange(1, 100_001, dtype=np.uint64),
        rng.integers(1, 2**32, 1_000_000, dtype=np.uint64),
        powers, powers - 1, powers + 1, np.array([2**32 - 1], dtype=np.uint64),
        np.array(DOUBLE_ROUNDED_RECIP, dtype=np.uint64),
    ])
    n = n[(n >= 1) & (n < 2**32)].astype(np.uint32)
    got = model.op(OP_RECIP, n)
    exact = exact_recip(np, n)
    compare(results, np, "recip.exact", got, exact, [("n", n)], "values")

    rounded_twice = f32_bits(np, (1.0 / n.astype(np.float64)).astype(np.float32))
    differ = np.flatnonzero(rounded_twice != got)
    confirmed = 0
    for k in differ:
        value = int(n[k])
        model_error = abs(Fraction(float(got[k:k + 1].view(np.float32)[0])) - Fraction(1, value))
        double_error = abs(Fraction(float(rounded_twice[k:k + 1].view(np.float32)[0])) - Fraction(1, value))
        if value in DOUBLE_ROUNDED_RECIP and model_error < double_error:
            confirmed += 1
    ok = confirmed == differ.size
    results.record("recip.float64", ok,
                   f"{n.size} values, {differ.size} differ from float64 1/n cast to float32, "
                   f"{confirmed} of them listed double-rounding cases where the model is nearer")

    zero = model.op(OP_RECIP, np.array([0], dtype=np.uint32))
    results.record("recip.zero", int(zero[0]) == 0, f"1/0 gives 0x{int(zero[0]):08X}")


# RECIPROCAL SQUARE ROOT
def check_rsqrt_table(results, np, model):
    table = np.array([model.lib.emb_rsqrt_seed(index) for index in range(4096)], dtype=np.uint32)
    bracket_bad = 0
    for index in range(4096):
        parity = index >> 11
        midpoint = (4097 + 2 * (index & 0x7FF)) << parity
        bits = int(table[index])
        mantissa = (bits & 0x7FFFFF) | 0x800000
        below = (2 * mantissa - 1) ** 2 * midpoint < 1 << 62
        above = (2 * mantissa + 1) ** 2 * midpoint > 1 << 62
        if (bits >> 23) != 126 or not (below and above):
            bracket_bad += 1
    results.record("rsqrt.seed.exact", bracket_bad == 0,
                   f"{bracket_bad} of 4096 entries are not 1/sqrt(midpoint) rounded to nearest")

    index = np.arange(4096)
    midpoint = (1.0 + (2 * (index & 0x7FF) + 1) / 4096.0) * np.exp2(index >> 11)
    via_double = f32_bits(np, (1.0 / np.sqrt(midpoint)).astype(np.float32))
    compare(results, np, "rsqrt.seed.float64", table, via_double, [("index", index)], "entries")
    return table


def rsqrt_spec(np, x, table):
    bits = x.astype(np.uint32)
    subnormal = (bits >> 23) == 0
    scaled = np.where(subnormal, f32_bits(np, bits.view(np.float32) * np.float32(2.0 ** 24)), bits)
    exponent = ((scaled >> 23) & 0xFF).astype(np.int64) - 127
    parity = exponent & 1
    index = (parity << 11) | ((scaled >> 12) & 0x7FF).astype(np.int64)
    seed = np.ldexp(table[index].view(np.float32), -((exponent - parity) // 2)).astype(np.float32)
    value = scaled.view(np.float32)
    residual = np.float32(1.0) - (value * seed) * seed
    result = seed + (np.float32(0.5) * seed) * residual
    result = np.where(subnormal, result * np.float32(2.0 ** 12), result).astype(np.float32)
    return f32_bits(np, result)


def rsqrt_sets(np, rng):
    mantissa = np.arange(1 << 23, dtype=np.uint32)
    yield "binade.e0", mantissa | np.uint32(127 << 23)
    yield "binade.e1", mantissa | np.uint32(128 << 23)
    yield "binade.lowest", mantissa | np.uint32(1 << 23)
    yield "subnormal", mantissa[1:]
    exponents = np.repeat(np.arange(1, 255, dtype=np.uint32), 4096)
    sample = rng.integers(0, 1 << 23, exponents.size, dtype=np.uint32)
    sample[::4096] = 0
    sample[1::4096] = 0x7FFFFF
    yield "all_exponents", (exponents << 23) | sample


def check_rsqrt(results, np, model, rng, table):
    worst = 0.0
    for label, x in rsqrt_sets(np, rng):
        got = model.op(OP_RSQRT, x)
        with np.errstate(all="ignore"):
            want = rsqrt_spec(np, x, table)
        compare(results, np, f"rsqrt.spec.{label}", got, want, [("x", x)], "values")

        reference = 1.0 / np.sqrt(x.view(np.float32).astype(np.float64))
        _, power = np.frexp(reference)
        ulp = np.ldexp(1.0, power - 24)
        error = np.abs(got.view(np.float32).astype(np.float64) - reference) / ulp
        largest = float(error.max())
        worst = max(worst, largest)
        over = int(np.count_nonzero(error > 2.0))
        results.record(f"rsqrt.ulp.{label}", over == 0,
                       f"{x.size} values, {over} beyond 2 ulp of float64, largest {largest:.3f} ulp")

    specials = np.array([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                         0xFFC00000, 0xBF800000, 0x80000001, 0xFF7FFFFF], dtype=np.uint32)
    expected = np.array([0x7F800000, 0xFF800000, 0x00000000, F32_QNAN, F32_QNAN, F32_QNAN,
                         F32_QNAN, F32_QNAN, F32_QNAN, F32_QNAN], dtype=np.uint32)
    with np.errstate(all="ignore"):
        numpy_value = canonical32(np, f32_bits(np, (1.0 / np.sqrt(specials.view(np.float32).astype(np.float64)))
                                             .astype(np.float32)))
    compare(results, np, "rsqrt.specials", model.op(OP_RSQRT, specials), expected,
            [("x", specials)], "values")
    compare(results, np, "rsqrt.specials.float64", model.op(OP_RSQRT, specials), numpy_value,
            [("x", specials)], "values")
    return worst


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build_dir", nargs="?", default="build")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    start = time.monotonic()
    results = Results()

    try:
        import numpy as np
        import ml_dtypes
    except ImportError as error:
        results.record("import", False, str(error))
        print(f"crosscheck: {results.passed} passed, {results.failed} failed")
        return 1

    try:
        model = Model(load_library(build_library(args.build_dir)), np)
    except (OSError, subprocess.CalledProcessError) as error:
        results.record("library", False, str(error))
        print(f"crosscheck: {results.passed} passed, {results.failed} failed")
        return 1

    rng = np.random.default_rng(args.seed)
    steps = (
        ("conversions", lambda: check_conversions(results, np, ml_dtypes, model, rng)),
        ("arithmetic", lambda: check_arithmetic(results, np, model, rng)),
        ("dequant", lambda: check_dequant(results, np, ml_dtypes, model, rng)),
        ("pooling", lambda: check_pooling(results, np, model, rng)),
        ("recip", lambda: check_recip(results, np, model, rng)),
        ("rsqrt", lambda: check_rsqrt(results, np, model, rng, check_rsqrt_table(results, np, model))),
    )
    for name, step in steps:
        try:
            step()
        except Exception as error:  # a crash in one group is a failure, the rest still run
            results.record(name, False, f"{type(error).__name__}: {error}")

    print(f"elapsed {time.monotonic() - start:.1f} s")
    if results.known:
        print(f"known issues: {results.known} checks fail for the reasons listed")
    print(f"crosscheck: {results.passed} passed, {results.failed} failed")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
