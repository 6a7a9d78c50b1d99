#include "mpim_model.h"

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define APERTURE 0xFFFFFFF000ULL

enum {
  OK = 0x0,
  WRITE_ERROR = 0x1,
  CANCELLED = 0x2,
  CONTEXT_DISABLED = 0x3,
  INVALID = 0x8,
  UNSUPPORTED = 0x9,
  REGION_FAULT = 0xA,
  READ_ERROR = 0xB
};
enum { NX = 1, UF = 2, OF = 4, NV = 8 };
enum { OPERAND_A = 0, OPERAND_B = 1, OPERAND_DST = 2, NONE = 3 };

struct fields {
  uint32_t opcode;
  uint32_t type;
  uint32_t cond;
  uint32_t b_scalar;
  uint32_t ctx;
  uint32_t length;
  uint64_t src_a;
  uint64_t src_b;
  uint64_t dst;
  uint64_t scalar;
};

struct integer_row {
  uint32_t opcode;
  uint32_t type;
  uint32_t cond;
  uint32_t b_scalar;
  uint64_t a;
  uint64_t b;
  uint64_t scalar;
  uint64_t expected;
};

static const struct integer_row integer_rows[] = {
    {0x10, 0, 0, 0, 0xFFFFFFFF, 0x2, 0, 0x1},
    {0x11, 1, 0, 0, 0x0, 0x1, 0, 0xFFFFFFFF},
    {0x12, 0, 0, 0, 0xFFFFFFFF, 0x1, 0, 0xFFFFFFFF},
    {0x12, 1, 0, 0, 0xFFFFFFFF, 0x1, 0, 0x1},
    {0x13, 2, 0, 0, 0x8000000000000000, 0x5, 0, 0x5},
    {0x13, 3, 0, 0, 0x8000000000000000, 0x5, 0, 0x8000000000000000},
    {0x14, 3, 0, 0, 0xF0F0F0F0F0F0F0F0, 0xFF00FF00FF00FF00, 0, 0xF000F000F000F000},
    {0x15, 0, 0, 0, 0x0F0F0000, 0x00F0F0F0, 0, 0x0FFFF0F0},
    {0x16, 1, 0, 0, 0xFFFF0000, 0x0FF00FF0, 0, 0xF00F0FF0},
    {0x17, 0, 0, 0, 0x1, 0x21, 0, 0x2},
    {0x17, 2, 0, 0, 0x1, 0x3F, 0, 0x8000000000000000},
    {0x18, 3, 0, 0, 0x8000000000000000, 0x41, 0, 0x4000000000000000},
    {0x18, 0, 0, 0, 0x80000000, 0x1F, 0, 0x1},
    {0x19, 1, 0, 0, 0x80000000, 0x4, 0, 0xF8000000},
    {0x19, 2, 0, 0, 0x8000000000000000, 0x3F, 0, 0xFFFFFFFFFFFFFFFF},
    {0x19, 0, 0, 0, 0x40000000, 0x1, 0, 0x20000000},
    {0x1A, 0, 2, 0, 0xFFFFFFFB, 0x7, 0x0, 0xFFFFFFFB},
    {0x1A, 1, 2, 0, 0xFFFFFFFB, 0x7, 0x0, 0x7},
    {0x1A, 2, 0, 0, 0x9, 0x7, 0x9, 0x9},
    {0x1A, 2, 1, 0, 0x9, 0x7, 0x9, 0x7},
    {0x1A, 3, 3, 0, 0x9, 0x7, 0x9, 0x9},
    {0x1A, 0, 4, 0, 0x9, 0x7, 0x9, 0x7},
    {0x1A, 0, 5, 0, 0x9, 0x7, 0xFFFFFFFF, 0x9},
    {0x1A, 1, 5, 0, 0x9, 0x7, 0xFFFFFFFF, 0x7},
    {0x10, 2, 0, 1, 0x1, 0xDEAD, 0x100000000, 0x100000001},
    {0x10, 0, 0, 1, 0x1, 0xDEAD, 0xAAAAAAAA00000001, 0x2},
    {0x01, 3, 0, 0, 0x0123456789ABCDEF, 0, 0, 0x0123456789ABCDEF},
    {0x02, 0, 0, 0, 0x55, 0, 0xAAAAAAAA12345678, 0x12345678},
    {0x02, 5, 0, 0, 0x55, 0, 0xAAAAAAAA12345678, 0xAAAAAAAA12345678},
};

struct fp_row {
  uint32_t opcode;
  uint32_t type;
  uint32_t b_scalar;
  uint64_t a;
  uint64_t b;
  uint64_t scalar;
  uint64_t expected;
  uint32_t flags;
};

static const struct fp_row fp_rows[] = {
    {0x20, 4, 0, 0x3F800000, 0x40000000, 0, 0x40400000, 0},
    {0x20, 4, 0, 0x3F800000, 0x33800000, 0, 0x3F800000, NX},
    {0x20, 4, 0, 0x3F800000, 0x33800001, 0, 0x3F800001, NX},
    {0x22, 4, 0, 0x7F7FFFFF, 0x40000000, 0, 0x7F800000, OF | NX},
    {0x22, 4, 0, 0x00800000, 0x3F000000, 0, 0x00400000, 0},
    {0x22, 4, 0, 0x00800001, 0x3F000000, 0, 0x00400000, UF | NX},
    {0x22, 4, 0, 0x3F7FFFFE, 0x00800001, 0, 0x00800000, NX},
    {0x22, 4, 0, 0x00000001, 0x40000000, 0, 0x00000002, 0},
    {0x20, 4, 0, 0x7F800000, 0xFF800000, 0, 0x7FC00000, NV},
    {0x20, 4, 0, 0x7F800001, 0x3F800000, 0, 0x7FC00000, NV},
    {0x20, 4, 0, 0x7FC12345, 0x3F800000, 0, 0x7FC00000, 0},
    {0x21, 4, 0, 0x3F800000, 0x3F800000, 0, 0x00000000, 0},
    {0x21, 4, 1, 0x40400000, 0, 0x3F800000, 0x40000000, 0},
    {0x23, 4, 0, 0x3F800001, 0xBF800002, 0x3F800001, 0x28800000, 0},
    {0x23, 4, 0, 0x7F800000, 0x7FC00000, 0x00000000, 0x7FC00000, NV},
    {0x20, 5, 0, 0x3FF0000000000000, 0x3CA0000000000000, 0, 0x3FF0000000000000, NX},
    {0x22, 5, 0, 0x7FEFFFFFFFFFFFFF, 0x4000000000000000, 0, 0x7FF0000000000000, OF | NX},
    {0x22, 5, 0, 0x0010000000000000, 0x3FE0000000000000, 0, 0x0008000000000000, 0},
    {0x22, 5, 0, 0x3FEFFFFFFFFFFFFE, 0x0010000000000001, 0, 0x0010000000000000, NX},
    {0x23, 5, 0, 0x3FF0000000000001, 0xBFF0000000000002, 0x3FF0000000000001, 0x3970000000000000, 0},
    {0x21, 5, 0, 0x7FF0000000000000, 0x7FF0000000000000, 0, 0x7FF8000000000000, NV},
    {0x20, 5, 1, 0x3FF0000000000000, 0, 0x4000000000000000, 0x4008000000000000, 0},
};

struct status_row {
  struct fields f;
  uint32_t status;
  uint32_t fault_operand;
  uint64_t fault_addr;
};

static const struct status_row status_rows[] = {
    {{0x01, 0, 0, 0, 1, 256, 0x10000, 0, 0x18000, 0}, OK, NONE, 0},
    {{0x01, 0, 0, 0, 0, 256, 0x10000, 0, 0x18000, 0}, CONTEXT_DISABLED, NONE, 0},
    {{0x03, 0, 0, 0, 0, 256, 0x10000, 0, 0x18000, 0}, CONTEXT_DISABLED, NONE, 0},
    {{0x03, 0, 0, 0, 1, 256, 0x10000, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x00, 0, 0, 0, 1, 256, 0x10000, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x10, 4, 0, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x20, 0, 0, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x01, 6, 0, 0, 1, 256, 0x10000, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x1A, 0, 6, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x1A, 0, 0, 1, 1, 256, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x23, 4, 0, 1, 1, 256, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x01, 0, 0, 1, 1, 256, 0x10000, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x02, 0, 0, 1, 1, 256, 0x10000, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x10, 0, 0, 0, 1, 16388, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x10, 2, 0, 0, 1, 12, 0x10000, 0x11000, 0x18000, 0}, INVALID, NONE, 0},
    {{0x01, 0, 0, 0, 1, 256, 0x10080, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x01, 0, 0, 0, 1, 256, 0x10000010000, 0, 0x18000, 0}, INVALID, NONE, 0},
    {{0x01, 0, 0, 0, 1, 256, 0x10000, 0, 0x18001, 0}, INVALID, NONE, 0},
    {{0x10, 0, 0, 0, 1, 256, 0x10000, 0x11040, 0x18000, 0}, INVALID, NONE, 0},
    {{0x10, 0, 0, 1, 1, 256, 0x10000, 0x11040, 0x18000, 0}, OK, NONE, 0},
    {{0x01, 0, 0, 0, 1, 256, 0x10000, 0x11040, 0x18000, 0}, OK, NONE, 0},
    {{0x02, 0, 0, 0, 1, 256, 0x10040, 0x11040, 0x18000, 0}, OK, NONE, 0},
    {{0x01, 0, 0, 0, 1, 16384, 0x10000, 0, 0x14000, 0}, OK, NONE, 0},
    {{0x01, 0, 0, 0, 1, 0, 0x900000, 0, 0x900000, 0}, OK, NONE, 0},
    {{0x01, 0, 0, 0, 1, 0, 0x900000, 0, 0x900010, 0}, INVALID, NONE, 0},
    {{0x01, 0, 0, 0, 1, 0x2000, 0x1F000, 0, 0x10000, 0}, REGION_FAULT, OPERAND_A, 0x20000},
    {{0x01, 0, 0, 0, 1, 256, 0x30000, 0, 0x10000, 0}, REGION_FAULT, OPERAND_A, 0x30000},
    {{0x10, 0, 0, 0, 1, 256, 0x10000, 0x30000, 0x10000, 0}, REGION_FAULT, OPERAND_B, 0x30000},
    {{0x10, 0, 0, 0, 1, 256, 0x30000, 0x30000, 0x10000, 0}, REGION_FAULT, OPERAND_A, 0x30000},
    {{0x01, 0, 0, 0, 1, 256, 0x20000, 0, 0x20000, 0}, REGION_FAULT, OPERAND_DST, 0x20000},
    {{0x01, 0, 0, 0, 2, 0x2000, 0x17000, 0, 0x10000, 0}, OK, NONE, 0},
    {{0x01, 0, 0, 0, 2, 0x4000, 0x17000, 0, 0x10000, 0}, REGION_FAULT, OPERAND_A, 0x1A100},
    {{0x01, 0, 0, 0, 2, 0x1000, 0x10000, 0, 0x17800, 0}, REGION_FAULT, OPERAND_DST, 0x18000},
    {{0x02, 0, 0, 0, 2, 0x800, 0x30000, 0, 0x17800, 0}, OK, NONE, 0},
    {{0x20, 4, 0, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0}, OK, NONE, 0},
};

struct region_row {
  uint32_t base;
  uint32_t limit;
  uint32_t ctrl;
};

static const struct region_row region_rows[] = {
    {0x100, 0x1FF, 0x00020007},
    {0x200, 0x20F, 0x00020003},
    {0x100, 0x17F, 0x00040007},
    {0x100, 0x1A0, 0x00040003},
    {0x000, 0xFFFFFFFF, 0x00020006},
};

static int failures;
static int checks;

static void check(int condition, const char *what, int index) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL %s %d\n", what, index);
}

static void to_words(uint64_t value, svBitVecVal *words) {
  words[0] = (svBitVecVal)value;
  words[1] = (svBitVecVal)(value >> 32);
}

static void make_descriptor(const struct fields *f, uint32_t sw_tag, svBitVecVal *words) {
  memset(words, 0, 64);
  words[0] = f->opcode | (f->type << 8) | (f->cond << 12) | (f->b_scalar << 15) | (f->ctx << 16);
  words[1] = sw_tag;
  words[2] = f->length;
  to_words(f->src_a, &words[4]);
  to_words(f->src_b, &words[6]);
  to_words(f->dst, &words[8]);
  to_words(f->scalar, &words[10]);
}

static int submit(const struct fields *f, uint32_t sw_tag) {
  svBitVecVal words[16];
  make_descriptor(f, sw_tag, words);
  return mpim_model_descriptor(words, 1);
}

static void init(int fp_enable) {
  svBitVecVal aperture[2];
  to_words(APERTURE, aperture);
  mpim_model_init(32, 32, fp_enable, aperture);
}

static void apb(int addr, int data) {
  check(mpim_model_apb_write_expect(addr, data, 0xF) == 1, "apb write accepted", addr);
  mpim_model_apb_write(addr, data);
}

static void set_regions(void) {
  for (int i = 0; i < (int)(sizeof(region_rows) / sizeof(region_rows[0])); i++) {
    apb(0x400 + 16 * i, (int)region_rows[i].base);
    apb(0x404 + 16 * i, (int)region_rows[i].limit);
    apb(0x408 + 16 * i, (int)region_rows[i].ctrl);
  }
}

static uint8_t mem_byte(uint64_t addr, int *known) {
  svBitVecVal a[2];
  svBitVecVal data[8];
  svBitVecVal mask;
  int index = (int)(addr & 31);
  to_words(addr & ~31ULL, a);
  mpim_model_mem_expect(a, data, &mask);
  *known = (mask >> index) & 1;
  return (uint8_t)(data[index >> 2] >> ((index & 3) * 8));
}

static uint64_t mem_value(uint64_t addr, unsigned bytes, int *known) {
  uint64_t value = 0;
  int all = 1;
  for (unsigned i = 0; i < bytes; i++) {
    int byte_known;
    value |= (uint64_t)mem_byte(addr + i, &byte_known) << (8 * i);
    all &= byte_known;
  }
  *known = all;
  return value;
}

static void preload(uint64_t addr, const uint8_t *bytes, size_t count) {
  for (size_t beat = 0; beat < count; beat += 32) {
    svBitVecVal a[2];
    svBitVecVal data[8];
    memset(data, 0, sizeof(data));
    for (size_t i = 0; i < 32 && beat + i < count; i++)
      data[i >> 2] |= (svBitVecVal)bytes[beat + i] << ((i & 3) * 8);
    to_words(addr + beat, a);
    mpim_model_mem_preload(a, data);
  }
}

static void preload_value(uint64_t addr, uint64_t value, unsigned bytes) {
  uint8_t beat[32];
  int known;
  for (int i = 0; i < 32; i++) beat[i] = mem_byte((addr & ~31ULL) + i, &known);
  for (unsigned i = 0; i < bytes; i++) beat[(addr & 31) + i] = (uint8_t)(value >> (8 * i));
  preload(addr & ~31ULL, beat, 32);
}

static uint8_t pattern(uint64_t addr, int seed) {
  return (uint8_t)(addr * 7 + seed * 13 + (addr >> 8));
}

static void preload_pattern(uint64_t addr, size_t count, int seed) {
  uint8_t bytes[256];
  for (size_t sector = 0; sector < count; sector += 256) {
    for (int i = 0; i < 256; i++) bytes[i] = pattern(addr + sector + i, seed);
    preload(addr + sector, bytes, 256);
  }
}

static void record_fields(int n, uint32_t *seq, uint32_t *status, uint32_t *operand, uint64_t *addr,
                          uint32_t *flags) {
  svBitVecVal rec[8];
  mpim_model_record(n, rec);
  *seq = rec[0];
  *status = (rec[1] >> 20) & 0xF;
  *flags = (rec[1] >> 24) & 0xF;
  *operand = (rec[1] >> 28) & 0x3;
  *addr = rec[2] | ((uint64_t)(rec[3] & 0xFF) << 32);
}

static void test_integer_and_fp(void) {
  uint32_t seq, status, operand, flags;
  uint64_t addr;
  init(1);
  apb(0x010, 0x2);
  set_regions();
  for (int i = 0; i < (int)(sizeof(integer_rows) / sizeof(integer_rows[0])); i++) {
    const struct integer_row *r = &integer_rows[i];
    unsigned size = (r->type == 0 || r->type == 1 || r->type == 4) ? 4 : 8;
    struct fields f = {r->opcode, r->type, r->cond, r->b_scalar, 1, size,
                       0x10000, 0x10100, 0x10200, r->scalar};
    int known;
    preload_value(0x10000, r->a, size);
    preload_value(0x10100, r->b, size);
    preload_value(0x10200 + size, 0xC3C3C3C3C3C3C3C3, 8);
    check(submit(&f, (uint32_t)i) == OK, "integer status", i);
    check(mem_value(0x10200, size, &known) == r->expected && known, "integer result", i);
    check(mem_value(0x10200 + size, 8, &known) == 0xC3C3C3C3C3C3C3C3, "integer past length", i);
  }
  for (int i = 0; i < (int)(sizeof(fp_rows) / sizeof(fp_rows[0])); i++) {
    const struct fp_row *r = &fp_rows[i];
    unsigned size = r->type == 4 ? 4 : 8;
    struct fields f = {r->opcode, r->type, 0, r->b_scalar, 1, size,
                       0x11000, 0x11100, 0x11200, r->scalar};
    int known;
    int n = mpim_model_record_count();
    preload_value(0x11000, r->a, size);
    preload_value(0x11100, r->b, size);
    check(submit(&f, 0x100 + (uint32_t)i) == OK, "fp status", i);
    check(mem_value(0x11200, size, &known) == r->expected && known, "fp result", i);
    record_fields(n, &seq, &status, &operand, &addr, &flags);
    check(flags == r->flags, "fp flags", i);
  }

  {
    struct fields f = {0x22, 4, 0, 0, 1, 8, 0x12000, 0x12100, 0x12200, 0};
    int n = mpim_model_record_count();
    preload_value(0x12000, 0x000000017F7FFFFF, 8);
    preload_value(0x12100, 0x3F80000040000000, 8);
    preload_value(0x12008, 0x7F8000017F800001, 8);
    check(submit(&f, 0) == OK, "sticky status", 0);
    record_fields(n, &seq, &status, &operand, &addr, &flags);
    check(flags == (OF | NX), "sticky flags", 0);
  }
}

static void test_statuses(void) {
  uint32_t seq, status, operand, flags;
  uint64_t addr;
  init(1);
  apb(0x010, 0x6);
  set_regions();
  for (int i = 0; i < (int)(sizeof(status_rows) / sizeof(status_rows[0])); i++) {
    const struct status_row *r = &status_rows[i];
    int n = mpim_model_record_count();
    check(submit(&r->f, 0xBEEF) == (int)r->status, "status", i);
    record_fields(n, &seq, &status, &operand, &addr, &flags);
    check(seq == (uint32_t)n && status == r->status, "record status", i);
    check(operand == r->fault_operand && addr == r->fault_addr, "record fault", i);
    apb(0x00C, 1);
  }

  init(0);
  apb(0x010, 0x2);
  set_regions();
  {
    struct fields valid = {0x20, 4, 0, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0};
    struct fields bad_type = {0x20, 2, 0, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0};
    struct fields disabled = {0x20, 4, 0, 0, 0, 256, 0x10000, 0x11000, 0x18000, 0};
    struct fields empty = {0x23, 5, 0, 0, 1, 0, 0x10000, 0x11000, 0x18000, 0};
    struct fields integer = {0x10, 0, 0, 0, 1, 256, 0x10000, 0x11000, 0x18000, 0};
    check(submit(&valid, 0) == UNSUPPORTED, "intmove fp", 0);
    apb(0x00C, 1);
    check(submit(&bad_type, 0) == INVALID, "intmove invalid", 0);
    apb(0x00C, 1);
    check(submit(&disabled, 0) == CONTEXT_DISABLED, "intmove disabled", 0);
    check(submit(&empty, 0) == UNSUPPORTED, "intmove empty fp", 0);
    apb(0x00C, 1);
    check(submit(&integer, 0) == OK, "intmove integer", 0);
  }
}

static void test_errors_and_cancel(void) {
  svBitVecVal sector[1];
  uint32_t seq, status, operand, flags;
  uint64_t addr;
  int known;
  struct fields add = {0x10, 0, 0, 0, 1, 0x1000, 0x10000, 0x10400, 0x18000, 0};
  struct fields add_b = {0x10, 0, 0, 0, 1, 0x1000, 0x16000, 0x11800, 0x18000, 0};
  struct fields fill = {0x02, 0, 0, 0, 1, 0x1000, 0x10000, 0, 0x18000, 0x11};
  struct fields copy = {0x01, 0, 0, 0, 1, 0x400, 0x10000, 0, 0x14000, 0};
  init(1);
  apb(0x010, 0x2);
  set_regions();
  preload_pattern(0x18000, 0x1000, 5);
  sector[0] = 0x105;
  mpim_model_inject_error(sector, 0);
  sector[0] = 0x120;
  mpim_model_inject_error(sector, 0);

  // sector 0x105 is offset 5 of a and offset 1 of b, so b is named
  check(submit(&add, 1) == READ_ERROR, "read error lowest offset", 0);
  record_fields(0, &seq, &status, &operand, &addr, &flags);
  check(operand == OPERAND_B && addr == 0x10500, "read error lowest offset fault", 0);
  check(mem_byte(0x18000, &known) == pattern(0x18000, 5) && known, "read error wrote nothing", 0);
  check(submit(&fill, 2) == CANCELLED, "cancelled after fault", 0);
  apb(0x00C, 2);
  check(mem_byte(0x18000, &known) == pattern(0x18000, 5), "cancelled wrote nothing", 0);
  apb(0x010, 0x0);
  check(submit(&fill, 3) == CANCELLED, "cancel before disable", 0);
  apb(0x00C, 1);
  check(submit(&fill, 4) == CONTEXT_DISABLED, "disabled after clear", 0);
  apb(0x010, 0x2);
  apb(0x00C, 1);
  check(submit(&fill, 5) == OK, "clear while clear", 0);
  check(mem_value(0x18FFC, 4, &known) == 0x11 && known, "fill ignores read error", 0);

  check(submit(&add_b, 6) == READ_ERROR, "read error b", 0);
  record_fields(5, &seq, &status, &operand, &addr, &flags);
  check(operand == OPERAND_B && addr == 0x12000, "read error b fault", 0);
  apb(0x00C, 1);

  sector[0] = 0x141;
  mpim_model_inject_error(sector, 1);
  sector[0] = 0x143;
  mpim_model_inject_error(sector, 1);
  preload_pattern(0x10000, 0x400, 6);
  check(submit(&copy, 7) == WRITE_ERROR, "write error", 0);
  record_fields(6, &seq, &status, &operand, &addr, &flags);
  check(operand == OPERAND_DST && addr == 0x14100, "write error fault", 0);
  mem_byte(0x14100, &known);
  check(!known, "write error sector unknown", 0);
  mem_byte(0x143FF, &known);
  check(!known, "write error second sector unknown", 0);
  check(mem_byte(0x14200, &known) == pattern(0x10200, 6) && known, "write error other sector", 0);
  check(submit(&fill, 8) == OK, "write error is not a fault", 0);
  check(mpim_model_record_count() == 8, "record count", 0);
}

static void test_data_paths(void) {
  int known;
  int good = 1;
  init(1);
  apb(0x010, 0x2);
  set_regions();

  {
    struct fields copy = {0x01, 0, 0, 0, 1, 260, 0x10000, 0, 0x12000, 0};
    preload_pattern(0x10000, 0x200, 1);
    preload_pattern(0x12000, 0x200, 2);
    check(submit(&copy, 0) == OK, "partial status", 0);
    for (int i = 0; i < 0x200; i++) {
      uint8_t want = i < 260 ? pattern(0x10000 + i, 1) : pattern(0x12000 + i, 2);
      good &= mem_byte(0x12000 + i, &known) == want && known;
    }
    check(good, "partial last sector", 0);
  }

  {
    struct fields up = {0x01, 0, 0, 0, 1, 0x400, 0x13000, 0, 0x13100, 0};
    struct fields down = {0x01, 0, 0, 0, 1, 0x400, 0x14100, 0, 0x14000, 0};
    preload_pattern(0x13000, 0x500, 3);
    preload_pattern(0x14000, 0x500, 4);
    check(submit(&up, 0) == OK && submit(&down, 0) == OK, "overlap status", 0);
    good = 1;
    for (int i = 0; i < 0x400; i++) {
      good &= mem_byte(0x13100 + i, &known) == pattern(0x13000 + i, 3);
      good &= mem_byte(0x14000 + i, &known) == pattern(0x14100 + i, 4);
    }
    check(good, "overlap copy", 0);
  }

  {
    struct fields add = {0x10, 1, 0, 0, 1, 0x200, 0x15000, 0x15100, 0x15100, 0};
    uint32_t a[128], b[128];
    preload_pattern(0x15000, 0x300, 7);
    for (int i = 0; i < 128; i++) {
      a[i] = (uint32_t)mem_value(0x15000 + 4 * i, 4, &known);
      b[i] = (uint32_t)mem_value(0x15100 + 4 * i, 4, &known);
    }
    check(submit(&add, 0) == OK, "overlap add status", 0);
    good = 1;
    for (int i = 0; i < 128; i++)
      good &= mem_value(0x15100 + 4 * i, 4, &known) == (uint32_t)(a[i] + b[i]);
    check(good, "overlap add", 0);
  }

  {
    struct fields empty = {0x01, 0, 0, 0, 1, 0, 0x16000, 0, 0x17000, 0};
    preload_pattern(0x17000, 0x100, 8);
    check(submit(&empty, 0) == OK, "zero length status", 0);
    check(mem_byte(0x17000, &known) == pattern(0x17000, 8), "zero length no write", 0);
  }
}

static void test_ring_and_reset(void) {
  uint32_t seq, status, operand, flags;
  uint64_t addr;
  int known;
  svBitVecVal rec[8];
  svBitVecVal words[16];
  struct fields fill = {0x02, 0, 0, 0, 1, 0x100, 0, 0, 0x18000, 0x22};
  struct fields bad = {0x03, 0, 0, 0, 1, 0x100, 0, 0, 0x18000, 0};
  init(1);
  apb(0x010, 0x2);
  apb(0x020, 0x800);
  apb(0x024, 1);
  set_regions();

  make_descriptor(&fill, 0x1234, words);
  check(mpim_model_descriptor(words, 0) == -1 && mpim_model_record_count() == 0, "refused", 0);
  check(submit(&fill, 0xA001) == OK, "ring first", 0);
  check(submit(&bad, 0xA002) == INVALID, "ring second", 0);
  apb(0x00C, 1);
  check(submit(&fill, 0xA003) == OK, "ring third", 0);
  mpim_model_record(1, rec);
  check(rec[0] == 1 && rec[1] == 0x3081A002 && rec[2] == 0 && rec[3] == 0, "record layout", 0);
  for (int i = 4; i < 8; i++) check(rec[i] == 0, "record reserved", i);
  check(mem_value(0x80000, 4, &known) == 2 && mem_value(0x80004, 4, &known) == 0x3001A003,
        "ring wrap", 0);
  check(mem_value(0x80024, 4, &known) == 0x3081A002, "ring slot one", 0);

  {
    svBitVecVal a[2];
    svBitVecVal b[2];
    svBitVecVal outside[2];
    svBitVecVal data[16];
    svBitVecVal mask[2];
    to_words(0x80000, a);
    mpim_model_host_read_expect(a, data, mask);
    check(mask[0] == 0xFFFFFFFF && mask[1] == 0xFFFFFFFF && data[0] == 0 && data[9] == 0,
          "ring read old", 0);
    check(mpim_model_host_read_alternative(a, data, mask) == 1 && mask[0] == 0xFFFFFFFF &&
              data[1] == 0x3001A001 && data[8] == 1 && data[9] == 0x3081A002,
          "ring read new", 0);
    check(mpim_model_ring_slot_first(a) == 0, "ring first pending", 0);
    to_words(0x80020, b);
    check(mpim_model_ring_slot_first(b) == 1, "ring first pending slot one", 0);
    to_words(0x80040, outside);
    check(mpim_model_ring_slot_first(outside) == -1, "ring first outside", 0);
    mpim_model_record_acknowledged(1);
    check(mpim_model_ring_slot_first(b) == 3, "ring first next lap", 0);
    mpim_model_host_read_expect(a, data, mask);
    check(data[1] == 0 && data[9] == 0x3081A002, "ring read out of order", 0);
    mpim_model_records_acknowledged(2);
    mpim_model_host_read_expect(a, data, mask);
    check(mask[0] == 0xFFFFFFFF && data[1] == 0x3001A001 && data[9] == 0x3081A002,
          "ring read second lap old", 0);
    check(mpim_model_host_read_alternative(a, data, mask) == 1 && data[0] == 2 &&
              data[1] == 0x3001A003 && data[9] == 0x3081A002,
          "ring read second lap new", 0);
    mpim_model_records_acknowledged(3);
    mpim_model_host_read_expect(a, data, mask);
    check(mask[0] == 0xFFFFFFFF && mask[1] == 0xFFFFFFFF && data[1] == 0x3001A003,
          "ring read stable", 0);
    check(mpim_model_ring_slot_first(a) == 4, "ring first after the last", 0);
    check(mpim_model_host_read_alternative(a, data, mask) == 0, "ring read one outcome", 0);
  }

  {
    struct fields from_ring = {0x01, 0, 0, 0, 1, 0x100, 0x80000, 0, 0x19000, 0};
    struct fields copy = {0x01, 0, 0, 0, 1, 0x100, 0x10000, 0, 0x1A000, 0};
    struct fields into_ring = {0x02, 0, 0, 0, 1, 0x40, 0, 0, 0x80000, 0x33};
    apb(0x410, 0);
    apb(0x414, 0x1000);
    apb(0x418, 0x00020007);
    check(submit(&from_ring, 0) == OK, "ring source status", 0);
    mem_byte(0x19000, &known);
    check(!known, "ring source unknown", 0);
    mem_byte(0x19040, &known);
    check(known, "past ring known", 0);
    check(submit(&into_ring, 0) == OK, "ring destination status", 0);
    mem_byte(0x80020, &known);
    check(!known, "ring destination unknown", 0);
    mem_byte(0x80000, &known);
    check(known, "ring record after destination", 0);
    mpim_model_records_acknowledged(5);
    preload_pattern(0x10000, 0x100, 9);
    check(submit(&copy, 0) == OK, "unacknowledged copy", 0);
  }

  mpim_model_reset();
  mem_byte(0x1A000, &known);
  check(!known, "reset unacknowledged", 0);
  check(mem_byte(0x18000, &known) == 0x22 && known, "reset keeps image", 0);
  check(mpim_model_record_count() == 0, "reset records", 0);
  {
    int value;
    check(mpim_model_apb_read_expect(0x024, &value) == 1 && value == 4, "reset ring size", 0);
    check(mpim_model_apb_read_expect(0x010, &value) == 1 && value == 0, "reset ctx enable", 0);
    check(mpim_model_apb_read_expect(0x408, &value) == 1 && value == 0, "reset region", 0);
  }
  apb(0x010, 0x2);
  set_regions();
  check(submit(&fill, 0xB001) == OK, "after reset", 0);
  record_fields(0, &seq, &status, &operand, &addr, &flags);
  check(seq == 0 && mem_value(0x4, 4, &known) == 0x3001B001, "after reset record", 0);
}

static void test_registers_and_host(void) {
  int value;
  svBitVecVal a[2];
  svBitVecVal data[16];
  svBitVecVal strb[2];
  svBitVecVal mask[2];
  svBitVecVal sector[1];
  init(1);
  check(mpim_model_apb_read_expect(0x000, &value) == 1 && value == 0x4D50494D, "id", 0);
  check(mpim_model_apb_read_expect(0x004, &value) == 1 && value == 0x20200101, "build", 0);
  init(0);
  check(mpim_model_apb_read_expect(0x004, &value) == 1 && value == 0x20200001, "build intmove", 0);
  check(mpim_model_apb_read_expect(0x008, &value) == 0, "status timing", 0);
  check(mpim_model_apb_read_expect(0x00C, &value) == 1 && value == 0, "control reads zero", 0);
  check(mpim_model_apb_read_expect(0x018, &value) == 2, "unmapped", 0);
  check(mpim_model_apb_read_expect(0x0B0, &value) == 2, "past counters", 0);
  check(mpim_model_apb_read_expect(0x800, &value) == 2, "past regions", 0);
  check(mpim_model_apb_read_expect(0x0AC, &value) == 0, "last counter", 0);
  check(mpim_model_apb_read_expect(0x014, &value) == 1 && value == 15, "read tags reset", 0);
  check(mpim_model_apb_write_expect(0x014, 0, 0xF) == 2, "read tags zero", 0);
  check(mpim_model_apb_write_expect(0x014, 33, 0xF) == 2, "read tags above 32", 0);
  apb(0x014, 32);
  check(mpim_model_apb_read_expect(0x014, &value) == 1 && value == 32, "read tags 32", 0);
  apb(0x014, 1);
  check(mpim_model_apb_read_expect(0x014, &value) == 1 && value == 1, "read tags 1", 0);
  check(mpim_model_apb_write_expect(0x024, 17, 0xF) == 2, "ring size too large", 0);
  check(mpim_model_apb_write_expect(0x024, 16, 0x3) == 2, "partial strobe", 0);
  mpim_model_apb_write(0x024, 17);
  check(mpim_model_apb_read_expect(0x024, &value) == 1 && value == 4, "ring size kept", 0);
  apb(0x024, 16);
  apb(0x034, 0xFF);
  apb(0x3FC + 0x10, 0x12345678);
  apb(0x7FC, 0x55);
  check(mpim_model_apb_read_expect(0x024, &value) == 1 && value == 16, "ring size", 0);
  check(mpim_model_apb_read_expect(0x034, &value) == 1 && value == 0xF, "irq enable", 0);
  check(mpim_model_apb_read_expect(0x7FC, &value) == 1 && value == 0, "region pad", 0);
  apb(0x7F8, -1);
  check(mpim_model_apb_read_expect(0x7F8, &value) == 1 && value == (int)0xFFFF0007,
        "region ctrl", 0);

  memset(data, 0, sizeof(data));
  for (int i = 0; i < 16; i++) data[i] = 0x01010101u * (uint32_t)(i + 1);
  strb[0] = 0x0000FFFF;
  strb[1] = 0x80000000;
  to_words(0x20040, a);
  mpim_model_host_write(a, data, strb);
  mpim_model_host_read(a, data);
  check(data[0] == 0x01010101 && data[3] == 0x04040404 && data[4] == 0 && data[15] == 0x10000000,
        "host strobes", 0);
  mpim_model_mem_forget(a, 1);
  mpim_model_host_read_expect(a, data, mask);
  check(mask[0] == 0xFFFFFFFE && mask[1] == 0xFFFFFFFF, "forget", 0);
  sector[0] = 0x200;
  mpim_model_inject_error(sector, 0);
  check(mpim_model_host_read_expect(a, data, mask) == 2 && mask[0] == 0 && mask[1] == 0,
        "host read error", 0);
  to_words(APERTURE + 0x40, a);
  check(mpim_model_host_read_expect(a, data, mask) == 2, "aperture read", 0);
  to_words(0x30000, a);
  check(mpim_model_host_read_expect(a, data, mask) == 0 && data[7] == 0 && mask[1] == 0xFFFFFFFF,
        "host read zero", 0);
}

static void test_interrupts(void) {
  struct fields fill = {0x02, 0, 0, 0, 1, 0x100, 0, 0, 0x18000, 0x22};
  struct fields bad = {0x03, 0, 0, 0, 1, 0x100, 0, 0, 0x18000, 0};
  svBitVecVal words[16];
  int value;
  init(1);
  apb(0x010, 0x2);
  set_regions();
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 0, "irq reset", 0);
  check(submit(&fill, 1) == OK, "irq fill", 0);
  check(mpim_model_apb_read_expect(0x030, &value) == 0, "irq completion pending", 0);
  mpim_model_settle();
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 1, "irq completion", 0);
  apb(0x034, 0xF);
  apb(0x010, 0xF);
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 1, "irq other write", 0);
  apb(0x030, 0x1);
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 0, "irq cleared", 0);
  check(submit(&bad, 2) == INVALID, "irq fault", 0);
  apb(0x00C, 1);
  mpim_model_settle();
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 3, "irq fault set", 0);
  make_descriptor(&fill, 3, words);
  mpim_model_descriptor(words, 0);
  mpim_model_settle();
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 0xB, "irq refused", 0);
  apb(0x030, 0x2);
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 0x9, "irq one bit", 0);
  apb(0x030, 0xF);
  check(submit(&fill, 4) == OK, "irq second fill", 0);
  apb(0x030, 0x1);
  mpim_model_settle();
  check(mpim_model_apb_read_expect(0x030, &value) == 0, "irq clear racing a cause", 0);
  apb(0x030, 0x1);
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 0, "irq clear after", 0);
  mpim_model_reset();
  check(mpim_model_apb_read_expect(0x030, &value) == 1 && value == 0, "irq after reset", 0);
}

// a record acknowledged before the model has its descriptor
static void test_early_acknowledgment(void) {
  struct fields fill = {0x02, 0, 0, 0, 1, 0x100, 0, 0, 0x18000, 0x22};
  svBitVecVal a[2];
  svBitVecVal data[16];
  svBitVecVal mask[2];
  init(1);
  apb(0x010, 0x2);
  apb(0x020, 0x800);
  apb(0x024, 1);
  set_regions();
  mpim_model_record_acknowledged(1);
  check(submit(&fill, 1) == OK && submit(&fill, 2) == OK, "early fills", 0);
  to_words(0x80000, a);
  check(mpim_model_host_read_alternative(a, data, mask) == 1, "first record pending", 0);
  mpim_model_host_read_expect(a, data, mask);
  check(data[0] == 0 && data[9] == 0x30010002 && data[8] == 1, "second record acknowledged early", 0);
  to_words(0x80020, a);
  check(mpim_model_ring_slot_first(a) == 3, "early acknowledgment moves the slot on", 0);
  to_words(0x80000, a);
  mpim_model_record_acknowledged(0);
  check(mpim_model_host_read_alternative(a, data, mask) == 0, "both acknowledged", 0);
}

// a reader of a queued command's result that saw an injected error instead
static void test_free_read_error(void) {
  struct fields copy = {0x01, 1, 0, 0, 1, 512, 0x10000, 0, 0x11000, 0};
  struct fields reader = {0x01, 1, 0, 0, 1, 512, 0x11000, 0, 0x12000, 0};
  uint32_t seq, status, operand, flags;
  uint64_t addr;
  int known;
  svBitVecVal sector[2];
  init(1);
  apb(0x010, 0x2);
  set_regions();
  preload_pattern(0x10000, 512, 1);
  preload_pattern(0x12000, 512, 2);
  check(submit(&copy, 1) == OK, "producer", 0);
  check(submit(&reader, 2) == OK, "reader", 0);
  to_words(0x11100, sector);
  check(mpim_model_take_read_error(0, 0, sector) == 0, "only the newest", 0);
  check(mpim_model_take_read_error(1, 0, sector) == 1, "newest taken", 0);
  record_fields(1, &seq, &status, &operand, &addr, &flags);
  check(status == READ_ERROR && operand == OPERAND_A && addr == 0x11100, "error record", 0);
  for (uint64_t at = 0x12000; at < 0x12200; at += 37)
    check(mem_value(at, 1, &known) == pattern(at, 2) && known, "reader destination restored",
          (int)at);
  check(mem_value(0x11104, 1, &known) == pattern(0x10104, 1), "producer kept", 0);
  check(submit(&copy, 3) == CANCELLED, "cancel after the taken error", 0);
}

int main(void) {
  test_integer_and_fp();
  test_statuses();
  test_errors_and_cancel();
  test_data_paths();
  test_ring_and_reset();
  test_registers_and_host();
  test_free_read_error();
  test_interrupts();
  test_early_acknowledgment();
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
