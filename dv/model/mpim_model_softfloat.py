#!/usr/bin/env python3

import argparse
import ctypes
import itertools
import random
import sys

import softfloatpy as sf

FADD, FSUB, FMUL, FMA = 0x20, 0x21, 0x22, 0x23
F32, F64 = 4, 5
NX, UF, OF, NV = 1, 2, 4, 8
CANONICAL_NAN = {F32: 0x7FC00000, F64: 0x7FF8000000000000}
SOURCE_A, SOURCE_B, DESTINATION = 0x10000, 0x10100, 0x10200

DIRECTED = {
    F32: [
        0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
        0x00800000, 0x80800000, 0x00800001, 0x00400000, 0x3F000000, 0x3F800000,
        0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x3F7FFFFE, 0x40000000, 0x33800000,
        0x34000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0x7F800000, 0xFF800000,
        0x7FC00000, 0x7FC12345, 0x7F800001, 0xFFA00000, 0x1F800000, 0x20000000,
    ],
    F64: [
        0x0000000000000000, 0x8000000000000000, 0x0000000000000001, 0x8000000000000001,
        0x000FFFFFFFFFFFFF, 0x800FFFFFFFFFFFFF, 0x0010000000000000, 0x8010000000000000,
        0x0010000000000001, 0x0008000000000000, 0x3FE0000000000000, 0x3FF0000000000000,
        0xBFF0000000000000, 0x3FF0000000000001, 0x3FEFFFFFFFFFFFFF, 0x3FEFFFFFFFFFFFFE,
        0x4000000000000000, 0x3CA0000000000000, 0x3CB0000000000000, 0x7FEFFFFFFFFFFFFF,
        0xFFEFFFFFFFFFFFFF, 0x7FE0000000000000, 0x7FF0000000000000, 0xFFF0000000000000,
        0x7FF8000000000000, 0x7FF8000000012345, 0x7FF0000000000001, 0xFFF4000000000000,
        0x1FF0000000000000, 0x2000000000000000,
    ],
}


def words(value, count):
    return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(count)]


def random_operand(rng, kind):
    width, exponent_bits = (32, 8) if kind == F32 else (64, 11)
    fraction_bits = width - 1 - exponent_bits
    top = (1 << exponent_bits) - 1
    exponent = rng.choice([0, 1, 2, top - 1, top - 2, top >> 1, rng.randrange(top + 1)])
    fraction = rng.choice([0, 1, (1 << fraction_bits) - 1, rng.getrandbits(fraction_bits)])
    return (rng.getrandbits(1) << (width - 1)) | (exponent << fraction_bits) | fraction


class Model:
    def __init__(self, library):
        self.lib = ctypes.CDLL(library)
        self.count = 0
        self.lib.mpim_model_init(32, 32, 1, self.vector(0xFFFFFFF000, 2))
        self.lib.mpim_model_apb_write(0x010, 0x1)
        self.lib.mpim_model_apb_write(0x404, 0xFFFFFFFF)
        self.lib.mpim_model_apb_write(0x408, 0x00010007)

    @staticmethod
    def vector(value, count):
        return (ctypes.c_uint32 * count)(*words(value, count))

    def preload(self, addr, value):
        self.lib.mpim_model_mem_preload(self.vector(addr, 2), self.vector(value, 8))

    def run(self, opcode, kind, a, b, s):
        size = 4 if kind == F32 else 8
        self.preload(SOURCE_A, a)
        self.preload(SOURCE_B, b)
        descriptor = opcode | (kind << 8) | (size << 64)
        descriptor |= (SOURCE_A << 128) | (SOURCE_B << 192) | (DESTINATION << 256) | (s << 320)
        status = self.lib.mpim_model_descriptor(self.vector(descriptor, 16), 1)
        data = (ctypes.c_uint32 * 8)()
        known = (ctypes.c_uint32 * 1)()
        record = (ctypes.c_uint32 * 8)()
        self.lib.mpim_model_mem_expect(self.vector(DESTINATION, 2), data, known)
        self.lib.mpim_model_record(self.count, record)
        self.count += 1
        result = sum(data[i] << (32 * i) for i in range(size // 4))
        return status, result, (record[1] >> 24) & 0xF


def reference(opcode, kind, a, b, s):
    size = 4 if kind == F32 else 8
    cls = sf.Float32 if kind == F32 else sf.Float64
    prefix = "f32" if kind == F32 else "f64"

    def load(bits):
        return cls.from_bytes(bits.to_bytes(size, "big"))

    sf.set_exception_flags(0)
    if opcode == FMA:
        value = getattr(sf, prefix + "_mul_add")(load(a), load(s), load(b))
    else:
        name = {FADD: "_add", FSUB: "_sub", FMUL: "_mul"}[opcode]
        value = getattr(sf, prefix + name)(load(a), load(b))
    raised = sf.get_exception_flags()
    flags = 0
    for bit, flag in ((NX, sf.ExceptionFlag.INEXACT), (UF, sf.ExceptionFlag.UNDERFLOW),
                      (OF, sf.ExceptionFlag.OVERFLOW), (NV, sf.ExceptionFlag.INVALID)):
        if raised & int(flag):
            flags |= bit
    result = int.from_bytes(value.to_bytes(), "big")
    if value.is_nan():
        result = CANONICAL_NAN[kind]
    return result, flags


def cases(seed, random_count):
    rng = random.Random(seed)
    for kind in (F32, F64):
        values = DIRECTED[kind]
        for opcode in (FADD, FSUB, FMUL):
            for a, b in itertools.product(values, values):
                yield opcode, kind, a, b, 0
        for a, b, s in itertools.product(values[::2], values[1::3], values[::3]):
            yield FMA, kind, a, b, s
        for _ in range(random_count):
            opcode = rng.choice((FADD, FSUB, FMUL, FMA))
            yield opcode, kind, *(random_operand(rng, kind) for _ in range(3))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("library")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=20000)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    model = Model(args.library)
    checked = failed = 0
    for opcode, kind, a, b, s in cases(args.seed, args.random):
        status, result, flags = model.run(opcode, kind, a, b, s)
        expected, expected_flags = reference(opcode, kind, a, b, s)
        checked += 1
        if status != 0 or result != expected or flags != expected_flags:
            failed += 1
            if failed <= 20:
                print(f"FAIL op {opcode:#x} type {kind} a {a:#x} b {b:#x} s {s:#x}: "
                      f"model {result:#x} flags {flags:#x}, softfloat {expected:#x} "
                      f"flags {expected_flags:#x}")
    print(f"{checked} operations, {failed} mismatches")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
