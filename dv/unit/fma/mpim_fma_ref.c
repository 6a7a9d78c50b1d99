#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

/* gcc ignores the fenv pragma, so every operand and result is volatile and the file is built
   with -ffp-contract=off -frounding-math to keep each operation and its flags in place */

/* verilator builds this file as c++ */
#ifdef __cplusplus
extern "C" {
#endif

enum { OP_FADD = 0x20, OP_FSUB = 0x21, OP_FMUL = 0x22, OP_FMA = 0x23 };

/* flag bits as in fp_flags_t: invalid, overflow, underflow, inexact */
enum { FLAG_INEXACT = 1, FLAG_UNDERFLOW = 2, FLAG_OVERFLOW = 4, FLAG_INVALID = 8 };

static uint64_t rng_state = 1;

static uint64_t next_random(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint32_t below(uint32_t bound) { return (uint32_t)(next_random() % bound); }

void fma_ref_seed(uint64_t seed) { rng_state = seed; }

/* format description */
typedef struct {
  int exp_bits;
  int frac_bits;
  int bias;
} format_t;

static const format_t double_format = {11, 52, 1023};
static const format_t single_format = {8, 23, 127};

static uint64_t frac_mask(const format_t *f) { return (1ull << f->frac_bits) - 1; }
static uint64_t exp_max(const format_t *f) { return (1ull << f->exp_bits) - 1; }

static uint64_t compose(const format_t *f, uint64_t sign, uint64_t exponent, uint64_t fraction) {
  return (sign << (f->exp_bits + f->frac_bits)) | (exponent << f->frac_bits) |
         (fraction & frac_mask(f));
}

static uint64_t exp_of(const format_t *f, uint64_t value) {
  return (value >> f->frac_bits) & exp_max(f);
}

/* random fraction, often with only a few leading bits set so that ties occur */
static uint64_t random_fraction(const format_t *f) {
  uint64_t fraction = next_random() & frac_mask(f);
  if (below(3) == 0) {
    int keep = (int)below((uint32_t)f->frac_bits + 1);
    fraction &= ~(frac_mask(f) >> keep);
  }
  return fraction;
}

static uint64_t clamp_exponent(const format_t *f, int64_t exponent) {
  if (exponent < 0) return 0;
  if (exponent > (int64_t)exp_max(f) - 1) return exp_max(f) - 1;
  return (uint64_t)exponent;
}

static uint64_t special_value(const format_t *f) {
  uint64_t sign = below(2);
  uint64_t top = exp_max(f);
  uint64_t quiet = 1ull << (f->frac_bits - 1);
  switch (below(10)) {
    case 0: return compose(f, sign, 0, 0);
    case 1: return compose(f, sign, top, 0);
    case 2: return compose(f, sign, top, quiet | (next_random() & (quiet - 1)));
    case 3: return compose(f, sign, top, (next_random() & (quiet - 1)) | 1);
    case 4: return compose(f, sign, 0, 1);
    case 5: return compose(f, sign, 0, frac_mask(f));
    case 6: return compose(f, sign, 1, 0);
    case 7: return compose(f, sign, top - 1, frac_mask(f));
    case 8: return compose(f, sign, (uint64_t)f->bias, 0);
    default: return compose(f, sign, (uint64_t)f->bias, 1);
  }
}

static uint64_t random_value(const format_t *f) {
  uint64_t sign = below(2);
  int64_t span = 2 * f->frac_bits + 16;
  switch (below(10)) {
    case 0:
    case 1: return next_random() & ((f->exp_bits == 11) ? ~0ull : 0xFFFFFFFFull);
    case 2: return special_value(f);
    case 3: return compose(f, sign, 0, random_fraction(f));
    case 4:
    case 5:
      return compose(f, sign, clamp_exponent(f, f->bias - span + below((uint32_t)(2 * span))),
                     random_fraction(f));
    case 6: return compose(f, sign, 1 + below((uint32_t)span), random_fraction(f));
    case 7: return compose(f, sign, exp_max(f) - 1 - below((uint32_t)span), random_fraction(f));
    default:
      return compose(f, sign, 1 + below((uint32_t)exp_max(f) - 1), random_fraction(f));
  }
}

/* an addend of about the size of a * s, for cancellation and ties */
static uint64_t nearby_addend(const format_t *f, uint64_t a, uint64_t s, int opcode) {
  int64_t exponent = (int64_t)exp_of(f, a);
  if (opcode == OP_FMA) exponent += (int64_t)exp_of(f, s) - f->bias;
  exponent += (int64_t)below(2 * (uint32_t)f->frac_bits + 8) - f->frac_bits - 4;
  return compose(f, below(2), clamp_exponent(f, exponent), random_fraction(f));
}

static double to_double(uint64_t bits) {
  double value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint64_t from_double(double value) {
  uint64_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static uint32_t from_float(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* the negated rounded product nudged by a few units, for massive cancellation */
static uint64_t cancelling_addend(const format_t *f, uint64_t a, uint64_t s, int opcode) {
  uint64_t rounded;
  int64_t nudge = (int64_t)below(9) - 4;
  if (f == &double_format) {
    volatile double x = to_double(a), y = to_double(s);
    volatile double product = (opcode == OP_FMA) ? x * y : x;
    rounded = from_double(product);
  } else {
    volatile float x = to_float((uint32_t)a), y = to_float((uint32_t)s);
    volatile float product = (opcode == OP_FMA) ? x * y : x;
    rounded = from_float(product);
  }
  if (exp_of(f, rounded) == exp_max(f)) return rounded;
  rounded = (uint64_t)((int64_t)rounded + nudge);
  if (opcode != OP_FSUB) rounded ^= 1ull << (f->exp_bits + f->frac_bits);
  return rounded & ((f->exp_bits == 11) ? ~0ull : 0xFFFFFFFFull);
}

static const int opcodes[4] = {OP_FADD, OP_FSUB, OP_FMUL, OP_FMA};

static void random_element(const format_t *f, int opcode, uint64_t *a, uint64_t *b,
                           uint64_t *s) {
  int64_t target;
  *a = random_value(f);
  *s = random_value(f);
  switch (below(8)) {
    case 0:
    case 1:
      if (opcode != OP_FMUL) {
        *b = nearby_addend(f, *a, *s, opcode);
        break;
      }
      /* products near either end of the range */
      if (below(2)) {
        target = 1 - f->bias - (int64_t)below(f->frac_bits + 4) + 4;
      } else {
        target = f->bias - 4 + (int64_t)below(8);
      }
      *b = compose(f, below(2), clamp_exponent(f, target + 2 * f->bias - (int64_t)exp_of(f, *a)),
                   random_fraction(f));
      break;
    case 2:
      *b = (opcode == OP_FMUL) ? random_value(f) : cancelling_addend(f, *a, *s, opcode);
      break;
    case 3:
      /* a subnormal factor, so that the product has leading zeros, against a close addend */
      *a = compose(f, below(2), 0, random_fraction(f));
      *s = compose(f, below(2), clamp_exponent(f, f->bias + (int64_t)below(3 * (uint32_t)f->frac_bits)),
                   random_fraction(f));
      if (opcode == OP_FMUL) {
        *b = *s;
      } else if (below(2)) {
        *b = cancelling_addend(f, *a, *s, opcode);
      } else {
        *b = nearby_addend(f, *a, *s, opcode);
      }
      break;
    default: *b = random_value(f); break;
  }
}

void fma_ref_random(int wide, int *opcode, uint64_t *a, uint64_t *b, uint64_t *s) {
  *opcode = opcodes[below(4)];
  if (wide) {
    random_element(&double_format, *opcode, a, b, s);
  } else {
    uint64_t a0, b0, s0, a1, b1, s1;
    random_element(&single_format, *opcode, &a0, &b0, &s0);
    random_element(&single_format, *opcode, &a1, &b1, &s1);
    *a = (a1 << 32) | a0;
    *b = (b1 << 32) | b0;
    *s = (s1 << 32) | s0;
  }
}

/* directed operands: every combination of the boundary values */
static const uint64_t directed_double[] = {
    0x0000000000000000ull, 0x8000000000000000ull, 0x3FF0000000000000ull, 0xBFF0000000000000ull,
    0x7FF0000000000000ull, 0xFFF0000000000000ull, 0x7FF8000000000000ull, 0xFFF8000000000123ull,
    0x7FF0000000000001ull, 0xFFF4000000000000ull, 0x0000000000000001ull, 0x8000000000000001ull,
    0x000FFFFFFFFFFFFFull, 0x0010000000000000ull, 0x8010000000000000ull, 0x7FEFFFFFFFFFFFFFull,
    0xFFEFFFFFFFFFFFFFull, 0x3FF0000000000001ull, 0x3FEFFFFFFFFFFFFFull, 0x3CA0000000000000ull,
    0x4000000000000000ull, 0x0008000000000000ull, 0x7FE0000000000000ull, 0x3FF8000000000000ull};

static const uint32_t directed_single[] = {
    0x00000000u, 0x80000000u, 0x3F800000u, 0xBF800000u, 0x7F800000u, 0xFF800000u,
    0x7FC00000u, 0xFFC00123u, 0x7F800001u, 0xFFA00000u, 0x00000001u, 0x80000001u,
    0x007FFFFFu, 0x00800000u, 0x80800000u, 0x7F7FFFFFu, 0xFF7FFFFFu, 0x3F800001u,
    0x3F7FFFFFu, 0x33800000u, 0x40000000u, 0x00400000u, 0x7F000000u, 0x3FC00000u};

#define NUM_DIRECTED 24

int fma_ref_directed(int index, int wide, int *opcode, uint64_t *a, uint64_t *b, uint64_t *s) {
  int per_op = NUM_DIRECTED * NUM_DIRECTED * NUM_DIRECTED;
  int i, j, k;
  if (index >= 4 * per_op) return 0;
  *opcode = opcodes[index / per_op];
  index %= per_op;
  i = index % NUM_DIRECTED;
  j = (index / NUM_DIRECTED) % NUM_DIRECTED;
  k = index / (NUM_DIRECTED * NUM_DIRECTED);
  if (wide) {
    *a = directed_double[i];
    *b = directed_double[j];
    *s = directed_double[k];
  } else {
    /* the high half sees the operands in another order */
    *a = ((uint64_t)directed_single[j] << 32) | directed_single[i];
    *b = ((uint64_t)directed_single[i] << 32) | directed_single[j];
    *s = ((uint64_t)directed_single[k] << 32) | directed_single[k];
  }
  return 1;
}

static int read_flags(void) {
  int raised = fetestexcept(FE_INVALID | FE_OVERFLOW | FE_UNDERFLOW | FE_INEXACT);
  int flags = 0;
  if (raised & FE_INVALID) flags |= FLAG_INVALID;
  if (raised & FE_OVERFLOW) flags |= FLAG_OVERFLOW;
  if (raised & FE_UNDERFLOW) flags |= FLAG_UNDERFLOW;
  if (raised & FE_INEXACT) flags |= FLAG_INEXACT;
  return flags;
}

static uint64_t eval_double(int opcode, uint64_t a_bits, uint64_t b_bits, uint64_t s_bits,
                            int *flags) {
  volatile double a = to_double(a_bits), b = to_double(b_bits), s = to_double(s_bits);
  volatile double result;
  feclearexcept(FE_ALL_EXCEPT);
  switch (opcode) {
    case OP_FADD: result = a + b; break;
    case OP_FSUB: result = a - b; break;
    case OP_FMUL: result = a * b; break;
    default: result = fma(a, s, b); break;
  }
  *flags = read_flags();
  if (opcode == OP_FMA && ((a == 0.0 && isinf(s)) || (isinf(a) && s == 0.0))) {
    *flags |= FLAG_INVALID;
  }
  if (isnan(result)) return 0x7FF8000000000000ull;
  return from_double(result);
}

static uint32_t eval_single(int opcode, uint32_t a_bits, uint32_t b_bits, uint32_t s_bits,
                            int *flags) {
  volatile float a = to_float(a_bits), b = to_float(b_bits), s = to_float(s_bits);
  volatile float result;
  feclearexcept(FE_ALL_EXCEPT);
  switch (opcode) {
    case OP_FADD: result = a + b; break;
    case OP_FSUB: result = a - b; break;
    case OP_FMUL: result = a * b; break;
    default: result = fmaf(a, s, b); break;
  }
  *flags = read_flags();
  if (opcode == OP_FMA && ((a == 0.0f && isinf(s)) || (isinf(a) && s == 0.0f))) {
    *flags |= FLAG_INVALID;
  }
  if (isnan(result)) return 0x7FC00000u;
  return from_float(result);
}

void fma_ref_eval(int wide, int opcode, uint64_t a, uint64_t b, uint64_t s, int active,
                  uint64_t *result, int *flags) {
  int low_flags, high_flags;
  if (wide) {
    *result = eval_double(opcode, a, b, s, &low_flags);
    *flags = (active & 1) ? low_flags : 0;
    return;
  }
  *result = eval_single(opcode, (uint32_t)a, (uint32_t)b, (uint32_t)s, &low_flags);
  *result |= (uint64_t)eval_single(opcode, (uint32_t)(a >> 32), (uint32_t)(b >> 32),
                                   (uint32_t)(s >> 32), &high_flags)
             << 32;
  *flags = ((active & 1) ? low_flags : 0) | ((active & 2) ? high_flags : 0);
}

#ifdef __cplusplus
}
#endif
