#include "mpim_model_internal.h"

#include <fenv.h>
#include <math.h>
#include <string.h>

// assumed: FMA raises invalid for infinity times zero even with a quiet
// NaN addend, as SoftFloat does
#define FMA_INF_ZERO_NAN_INVALID 1

unsigned mpim_element_bytes(uint32_t type) {
  return (type == TYPE_I32 || type == TYPE_U32 || type == TYPE_F32) ? 4 : 8;
}

uint64_t mpim_width_mask(unsigned bytes) { return bytes == 4 ? 0xFFFFFFFFULL : ~0ULL; }

static int64_t as_signed(uint64_t value, unsigned bytes) {
  return bytes == 4 ? (int64_t)(int32_t)(uint32_t)value : (int64_t)value;
}

static int less_than(uint64_t a, uint64_t b, uint32_t type) {
  unsigned bytes = mpim_element_bytes(type);
  if (type == TYPE_I32 || type == TYPE_I64) return as_signed(a, bytes) < as_signed(b, bytes);
  return a < b;
}

static int condition_holds(uint32_t cond, uint64_t a, uint64_t s, uint32_t type) {
  switch (cond) {
    case 0: return a == s;
    case 1: return a != s;
    case 2: return less_than(a, s, type);
    case 3: return !less_than(s, a, type);
    case 4: return less_than(s, a, type);
    default: return !less_than(a, s, type);
  }
}

uint64_t mpim_integer_op(uint32_t opcode, uint32_t type, uint32_t cond, uint64_t a, uint64_t b,
                    uint64_t s) {
  unsigned bytes = mpim_element_bytes(type);
  uint64_t mask = mpim_width_mask(bytes);
  unsigned shift = (unsigned)(b & (bytes * 8 - 1));
  uint64_t result = 0;
  switch (opcode) {
    case OP_ADD: result = a + b; break;
    case OP_SUB: result = a - b; break;
    case OP_MIN: result = less_than(b, a, type) ? b : a; break;
    case OP_MAX: result = less_than(a, b, type) ? b : a; break;
    case OP_AND: result = a & b; break;
    case OP_OR: result = a | b; break;
    case OP_XOR: result = a ^ b; break;
    case OP_SLL: result = a << shift; break;
    case OP_SRL: result = a >> shift; break;
    case OP_SRA:
      result = a >> shift;
      if (((a >> (bytes * 8 - 1)) & 1) && shift != 0) result |= mask & ~(mask >> shift);
      break;
    default: result = condition_holds(cond, a, s, type) ? a : b; break;
  }
  return result & mask;
}

static fenv_t saved_environment;

void mpim_fp_begin(void) {
  fegetenv(&saved_environment);
  fesetenv(FE_DFL_ENV);
}

uint32_t mpim_fp_end(void) {
  int raised = fetestexcept(FE_ALL_EXCEPT);
  uint32_t flags = 0;
  if (raised & FE_INEXACT) flags |= FLAG_NX;
  if (raised & FE_UNDERFLOW) flags |= FLAG_UF;
  if (raised & FE_OVERFLOW) flags |= FLAG_OF;
  if (raised & FE_INVALID) flags |= FLAG_NV;
  fesetenv(&saved_environment);
  return flags;
}

uint64_t mpim_f32_op(uint32_t opcode, uint32_t a_bits, uint32_t b_bits, uint32_t s_bits,
                uint32_t *flags) {
  volatile float a, b, s, result;
  uint32_t bits;
  memcpy((void *)&a, &a_bits, 4);
  memcpy((void *)&b, &b_bits, 4);
  memcpy((void *)&s, &s_bits, 4);
  switch (opcode) {
    case OP_FADD: result = a + b; break;
    case OP_FSUB: result = a - b; break;
    case OP_FMUL: result = a * b; break;
    default: result = fmaf(a, s, b); break;
  }
  // x86 fma leaves invalid clear when the addend is a quiet NaN
  if (FMA_INF_ZERO_NAN_INVALID && opcode == OP_FMA &&
      ((isinf(a) && s == 0.0f) || (a == 0.0f && isinf(s))))
    *flags |= FLAG_NV;
  if (isnan(result)) return 0x7FC00000u;
  memcpy(&bits, (const void *)&result, 4);
  return bits;
}

uint64_t mpim_f64_op(uint32_t opcode, uint64_t a_bits, uint64_t b_bits, uint64_t s_bits,
                uint32_t *flags) {
  volatile double a, b, s, result;
  uint64_t bits;
  memcpy((void *)&a, &a_bits, 8);
  memcpy((void *)&b, &b_bits, 8);
  memcpy((void *)&s, &s_bits, 8);
  switch (opcode) {
    case OP_FADD: result = a + b; break;
    case OP_FSUB: result = a - b; break;
    case OP_FMUL: result = a * b; break;
    default: result = fma(a, s, b); break;
  }
  // x86 fma leaves invalid clear when the addend is a quiet NaN
  if (FMA_INF_ZERO_NAN_INVALID && opcode == OP_FMA &&
      ((isinf(a) && s == 0.0) || (a == 0.0 && isinf(s))))
    *flags |= FLAG_NV;
  if (isnan(result)) return 0x7FF8000000000000ULL;
  memcpy(&bits, (const void *)&result, 8);
  return bits;
}
