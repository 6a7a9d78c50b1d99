#!/usr/bin/env python3
"""Write the directed binary32 and binary64 cases of FADD, FSUB, FMUL and FMA.

Every expected result and flag set comes from softfloatpy (Berkeley SoftFloat)
in round to nearest even with tininess detected after rounding. A NaN result
is replaced by the canonical quiet NaN of the engine. FMA is A * S + B.

usage: dv/tests/cases/gen_fp_cases.py [output folder]
"""
import random
import sys
from importlib.metadata import version
from pathlib import Path

import softfloatpy as sf

FADD, FSUB, FMUL, FMA = 0x20, 0x21, 0x22, 0x23
OPCODES = (FADD, FSUB, FMUL, FMA)
NX, UF, OF, NV = 1, 2, 4, 8
PER_CATEGORY = 6
SEED = 20261220


class Format:
    def __init__(self, name, width, exponent_bits):
        self.name = name
        self.width = width
        self.exponent_bits = exponent_bits
        self.fraction_bits = width - 1 - exponent_bits
        self.bias = (1 << (exponent_bits - 1)) - 1
        self.top = (1 << exponent_bits) - 1
        self.prefix = "f32" if width == 32 else "f64"
        self.cls = sf.Float32 if width == 32 else sf.Float64
        self.canonical_nan = (0x7FC << 20) if width == 32 else (0x7FF8 << 48)

    def pack(self, sign, exponent, fraction):
        return (sign << (self.width - 1)) | (exponent << self.fraction_bits) | fraction

    def exponent(self, bits):
        return (bits >> self.fraction_bits) & self.top

    def fraction(self, bits):
        return bits & ((1 << self.fraction_bits) - 1)

    def is_nan(self, bits):
        return self.exponent(bits) == self.top and self.fraction(bits) != 0

    def is_inf(self, bits):
        return self.exponent(bits) == self.top and self.fraction(bits) == 0

    def is_subnormal(self, bits):
        return self.exponent(bits) == 0 and self.fraction(bits) != 0

    def is_zero(self, bits):
        return bits & ((1 << (self.width - 1)) - 1) == 0

    def is_finite(self, bits):
        return self.exponent(bits) != self.top

    def max_finite(self, sign=0):
        return self.pack(sign, self.top - 1, (1 << self.fraction_bits) - 1)

    def value(self, sign, unbiased, fraction=0):
        return self.pack(sign, unbiased + self.bias, fraction)


def evaluate(fmt, opcode, a, b, s, tininess=sf.TininessMode.AFTER_ROUNDING):
    def load(bits):
        return fmt.cls.from_bytes(bits.to_bytes(fmt.width // 8, "big"))

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(tininess)
    sf.set_exception_flags(0)
    if opcode == FMA:
        value = getattr(sf, fmt.prefix + "_mul_add")(load(a), load(s), load(b))
    else:
        name = {FADD: "_add", FSUB: "_sub", FMUL: "_mul"}[opcode]
        value = getattr(sf, fmt.prefix + name)(load(a), load(b))
    raised = sf.get_exception_flags()
    flags = 0
    for bit, flag in ((NX, sf.ExceptionFlag.INEXACT), (UF, sf.ExceptionFlag.UNDERFLOW),
                      (OF, sf.ExceptionFlag.OVERFLOW), (NV, sf.ExceptionFlag.INVALID)):
        if raised & int(flag):
            flags |= bit
    result = int.from_bytes(value.to_bytes(), "big")
    if fmt.is_nan(result):
        result = fmt.canonical_nan
    return result, flags


def interesting(fmt):
    """Operand pool: boundaries of every range, both signs, and NaNs."""
    f = fmt.fraction_bits
    full = (1 << f) - 1
    half = 1 << (f - 1)
    magnitudes = [
        0, 1, 2, 3, half, full - 1, full,
        fmt.pack(0, 1, 0), fmt.pack(0, 1, 1), fmt.pack(0, 1, full), fmt.pack(0, 2, 0),
        fmt.value(0, 0), fmt.value(0, 0, 1), fmt.value(0, -1, full), fmt.value(0, -1, full - 1),
        fmt.value(0, 1), fmt.value(0, 0, half), fmt.value(0, -1),
        fmt.value(0, -f - 1), fmt.value(0, -f), fmt.value(0, -f, 1),
        fmt.value(0, fmt.bias // 2), fmt.value(0, -(fmt.bias // 2)),
        fmt.value(0, -(fmt.bias // 2) - 1, full),
        fmt.max_finite(), fmt.pack(0, fmt.top - 1, 0), fmt.pack(0, fmt.top - 1, full - 1),
        fmt.pack(0, fmt.top - 2, full), fmt.value(0, fmt.bias - 1, half),
        fmt.pack(0, fmt.top, 0),
    ]
    values = [m | (sign << (fmt.width - 1)) for m in magnitudes for sign in (0, 1)]
    values += [fmt.canonical_nan, fmt.canonical_nan | 0x12345, fmt.pack(0, fmt.top, 1),
               fmt.pack(1, fmt.top, half >> 1), fmt.pack(1, fmt.top, half | 7)]
    return values


def categories(fmt, opcode, a, b, s, result, flags):
    """Names of the directed categories a case belongs to."""
    inputs = (a, s, b) if opcode == FMA else (a, b)
    finite_inputs = all(fmt.is_finite(x) for x in inputs)
    names = []
    if any(fmt.is_subnormal(x) for x in inputs):
        names.append("subnormal_in")
    if fmt.is_subnormal(result):
        names.append("subnormal_out_uf" if flags & UF else "subnormal_out_exact")
    if flags & UF and not fmt.is_subnormal(result):
        names.append("underflow_rounded")
    if flags & OF:
        names.append("overflow_inf")
    if finite_inputs and result & ~(1 << (fmt.width - 1)) == fmt.max_finite() and flags & NX:
        names.append("rounded_to_max")
    if any(fmt.is_nan(x) for x in inputs):
        names.append("nan_in_invalid" if flags & NV else "nan_in_quiet")
    elif flags & NV:
        names.append("invalid")
    if fmt.is_zero(result) and finite_inputs:
        names.append("zero_negative" if result >> (fmt.width - 1) else "zero_positive")
    return names


def constructed(fmt):
    """Cases no pool reaches often: ties, and tininess after rounding."""
    p = fmt.fraction_bits + 1
    f = fmt.fraction_bits
    emin = 1 - fmt.bias
    one = fmt.value(0, 0)
    cases = []

    # ties to even, in the normal and in the subnormal range
    cases.append(("tie_even_down", FADD, one, fmt.value(0, -p), 0))
    cases.append(("tie_even_up", FADD, fmt.value(0, 0, 1), fmt.value(0, -p), 0))
    cases.append(("tie_even_down", FSUB, one, fmt.value(1, -p), 0))
    cases.append(("tie_even_up", FSUB, fmt.value(1, 0, 1), fmt.value(0, -p), 0))
    cases.append(("tie_subnormal_zero", FMUL, 1, fmt.value(0, -1), 0))
    cases.append(("tie_subnormal_up", FMUL, 3, fmt.value(0, -1), 0))
    cases.append(("tie_subnormal_down", FMUL, 5, fmt.value(1, -1), 0))
    cases.append(("tie_even_up", FMA, fmt.value(0, 0, 1), fmt.value(0, -p), one))
    cases.append(("tie_even_down", FMA, one, fmt.value(0, -p), one))

    # products just below the smallest normal: tiny before rounding only, so
    # inexact without underflow, or tiny after rounding too, so underflow
    sign = 1 << (fmt.width - 1)
    found = {}
    for k in range(2, p):
        for j in range(2, p):
            low = fmt.value(0, emin // 2, 1 << (f - k))
            high = fmt.value(0, emin - emin // 2 - 1, (1 << f) - (1 << (f - j + 1)))
            _, after = evaluate(fmt, FMUL, low, high, 0)
            _, before = evaluate(fmt, FMUL, low, high, 0, sf.TininessMode.BEFORE_ROUNDING)
            if before & UF and not after & UF:
                found.setdefault("tiny_before_only", (low, high))
            elif after & UF:
                found.setdefault("tiny_after", (low, high))
    for name, (low, high) in sorted(found.items()):
        cases.append((name, FMUL, low, high, 0))
        cases.append((name, FMUL, high | sign, low, 0))
        cases.append((name, FMA, low, 0, high))

    # just below and at the overflow threshold
    top = fmt.max_finite()
    quarter = fmt.value(0, fmt.bias - p - 1)
    half_ulp = fmt.value(0, fmt.bias - p)
    cases.append(("rounded_to_max", FADD, top, quarter, 0))
    cases.append(("overflow_tie", FADD, top, half_ulp, 0))
    cases.append(("overflow_tie", FSUB, top | sign, half_ulp, 0))
    cases.append(("overflow_inf", FMUL, top, fmt.value(0, 0, 1), 0))
    cases.append(("rounded_to_max", FMA, top, quarter, one))
    cases.append(("overflow_tie", FMA, top, half_ulp, one))

    # signed zeros
    cases.append(("zero_positive", FADD, one, one | sign, 0))
    cases.append(("zero_negative", FADD, sign, sign, 0))
    cases.append(("zero_negative", FSUB, sign, 0, 0))
    cases.append(("zero_negative", FMUL, sign, one, 0))
    cases.append(("zero_negative", FMA, sign, sign, one))
    cases.append(("zero_positive", FMA, one, one, one | sign))

    # invalid, and zero times infinity with a quiet NaN addend
    inf = fmt.pack(0, fmt.top, 0)
    cases.append(("invalid", FSUB, inf, inf, 0))
    cases.append(("invalid", FADD, inf, inf | sign, 0))
    cases.append(("invalid", FMUL, 0, inf, 0))
    cases.append(("invalid", FMA, 0, fmt.canonical_nan, inf))
    cases.append(("invalid", FMA, inf, fmt.canonical_nan | 1, 0))
    cases.append(("invalid", FMA, inf, inf | sign, one))
    return cases


def directed(fmt, rng):
    cases = constructed(fmt)
    pool = interesting(fmt)
    chosen = {}
    for opcode in OPCODES:
        candidates = []
        if opcode == FMA:
            for _ in range(60000):
                candidates.append((rng.choice(pool), rng.choice(pool), rng.choice(pool)))
        else:
            candidates = [(a, b, 0) for a in pool for b in pool]
        rng.shuffle(candidates)
        for a, b, s in candidates:
            result, flags = evaluate(fmt, opcode, a, b, s)
            for name in categories(fmt, opcode, a, b, s, result, flags):
                picked = chosen.setdefault((opcode, name), [])
                if len(picked) < PER_CATEGORY:
                    picked.append((name, opcode, a, b, s))
    for key in sorted(chosen):
        cases += chosen[key]
    return cases


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).parent
    rng = random.Random(SEED)
    for fmt in (Format("f32", 32, 8), Format("f64", 64, 11)):
        digits = fmt.width // 4
        lines = [f"# generated by dv/tests/cases/gen_fp_cases.py from softfloatpy "
                 f"{version('softfloatpy')}, round to nearest even, tininess after rounding\n",
                 "# name opcode a b s result flags(NV OF UF NX)\n"]
        for name, opcode, a, b, s in directed(fmt, rng):
            result, flags = evaluate(fmt, opcode, a, b, s)
            lines.append(f"{name} {opcode:02x} {a:0{digits}x} {b:0{digits}x} {s:0{digits}x} "
                         f"{result:0{digits}x} {flags:x}\n")
        (folder / f"fp_{fmt.name}.txt").write_text("".join(lines))


if __name__ == "__main__":
    main()
