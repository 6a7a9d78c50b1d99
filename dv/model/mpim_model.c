#include "mpim_model.h"
#include "mpim_model_internal.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define APERTURE_BYTES 4096
#define MAX_LENGTH 16384
#define RECORD_BYTES 32
#define REGION_COUNT 64
#define MAX_RING_SIZE 16
#define ID_VALUE 0x4D50494Du
#define BUILD_VERSION 1u
#define ENGINE_READ_TAGS_RESET 15u
#define ENGINE_READ_TAGS_MAX 32u

enum status {
  STATUS_OK = 0x0,
  STATUS_WRITE_ERROR = 0x1,
  STATUS_CANCELLED = 0x2,
  STATUS_CONTEXT_DISABLED = 0x3,
  STATUS_INVALID = 0x8,
  STATUS_UNSUPPORTED = 0x9,
  STATUS_REGION_FAULT = 0xA,
  STATUS_READ_ERROR = 0xB
};

enum operand { OPERAND_A, OPERAND_B, OPERAND_DST, OPERAND_NONE };

enum region_ctrl_bit { REGION_VALID = 1, REGION_READ = 2, REGION_WRITE = 4 };

enum apb_answer { APB_TIMING = 0, APB_VALUE = 1, APB_SLVERR = 2 };

enum register_offset {
  REG_ID = 0x000,
  REG_BUILD = 0x004,
  REG_STATUS = 0x008,
  REG_CONTROL = 0x00C,
  REG_CTX_ENABLE = 0x010,
  REG_ENGINE_READ_TAGS = 0x014,
  REG_RING_BASE = 0x020,
  REG_RING_SIZE = 0x024,
  REG_RING_PRODUCER = 0x028,
  REG_RING_CONSUMER = 0x02C,
  REG_IRQ_STATUS = 0x030,
  REG_IRQ_ENABLE = 0x034,
  REG_COUNTER_FIRST = 0x040,
  REG_COUNTER_LAST = 0x0AC,
  REG_REGION_FIRST = 0x400,
  REG_REGION_LAST = 0x7FC,
  REG_ADDR_MASK = 0xFFF
};

// assumed: reserved register bits read as zero, an APB address with bits
// [1:0] set is unmapped, a read-only register ignores writes without
// PSLVERR, and RING_SIZE takes PSLVERR when the whole word is above 16.
#define CTX_ENABLE_MASK 0x0000FFFFu
#define RING_SIZE_MASK 0x0000001Fu
#define IRQ_ENABLE_MASK 0x0000000Fu
#define REGION_CTRL_MASK 0xFFFF0007u
#define UNALIGNED_APB_IS_UNMAPPED 1
#define READ_ONLY_WRITE_SLVERR 0

// assumed: a destination or ring sector that got a write error is
// unpredictable as a whole, and flags are zero unless the command executed
#define WRITE_ERROR_POISONS_SECTOR 1
#define FLAGS_ONLY_WHEN_EXECUTED 1

struct sector_set {
  uint32_t *sectors;
  size_t count;
  size_t capacity;
};

struct record_entry {
  uint32_t words[RECORD_BYTES / 4];
  uint64_t record_addr;
  uint64_t dst;
  uint32_t written_bytes;
  int acknowledged;
  uint8_t prior[RECORD_BYTES];
  uint8_t prior_known[RECORD_BYTES];
};

// an interrupt cause that may not be visible yet stays unknown until the
// testbench reports the engine idle
struct irq_bit {
  int known;
  int value;
  int pending;
  int will_set;
};

enum irq_cause { IRQ_COMPLETION, IRQ_FAULT, IRQ_WRITE_ERROR, IRQ_REFUSED, IRQ_COUNT };

struct descriptor {
  uint32_t opcode;
  uint32_t type;
  uint32_t cond;
  uint32_t b_scalar;
  uint32_t ctx;
  uint32_t sw_tag;
  uint32_t length;
  uint64_t src_a;
  uint64_t src_b;
  uint64_t dst;
  uint64_t scalar;
};

struct outcome {
  uint32_t status;
  uint32_t flags;
  uint32_t fault_operand;
  uint64_t fault_addr;
};

static struct {
  struct sector_set read_errors;
  struct sector_set write_errors;

  int num_ports;
  int queue_depth;
  int fp_enable;
  uint64_t aperture_base;

  uint32_t ctx_enable;
  uint32_t engine_read_tags;
  uint32_t ring_base;
  uint32_t ring_size;
  uint32_t ring_consumer;
  uint32_t irq_enable;
  uint32_t region_base[REGION_COUNT];
  uint32_t region_limit[REGION_COUNT];
  uint32_t region_ctrl[REGION_COUNT];
  int cancel_mode;

  struct record_entry *records;
  size_t record_count;
  int undo_valid;
  uint64_t undo_dst;
  uint32_t undo_length;
  size_t record_capacity;
  size_t first_unacknowledged;
  size_t *early_acks;
  size_t early_ack_count;
  size_t early_ack_capacity;
  struct irq_bit irq[IRQ_COUNT];
  uint64_t write_error_count;
} model;

static uint8_t a_bytes[MAX_LENGTH];
static uint8_t b_bytes[MAX_LENGTH];
static uint8_t a_known[MAX_LENGTH];
static uint8_t b_known[MAX_LENGTH];
static uint8_t result_bytes[MAX_LENGTH];
static uint8_t result_known[MAX_LENGTH];
static uint8_t undo_bytes[MAX_LENGTH];
static uint8_t undo_known[MAX_LENGTH];

static void *checked_realloc(void *pointer, size_t bytes) {
  void *grown = realloc(pointer, bytes);
  if (grown == NULL) abort();
  return grown;
}

static uint64_t words_to_u64(const svBitVecVal *words, int first) {
  return (uint64_t)words[first] | ((uint64_t)words[first + 1] << 32);
}

static uint64_t vec_addr(const svBitVecVal *addr) {
  return ((uint64_t)addr[0] | ((uint64_t)(addr[1] & 0xFF) << 32)) & ADDR_MASK;
}

static int vec_byte(const svBitVecVal *vec, int index) {
  return (vec[index >> 2] >> ((index & 3) * 8)) & 0xFF;
}

static int vec_bit(const svBitVecVal *vec, int index) {
  return (vec[index >> 5] >> (index & 31)) & 1;
}

// injected vault errors

static int sector_set_has(const struct sector_set *set, uint64_t sector) {
  for (size_t i = 0; i < set->count; i++)
    if (set->sectors[i] == sector) return 1;
  return 0;
}

static void sector_set_add(struct sector_set *set, uint32_t sector) {
  if (sector_set_has(set, sector)) return;
  if (set->count == set->capacity) {
    set->capacity = set->capacity ? set->capacity * 2 : 16;
    set->sectors =
        (uint32_t *)checked_realloc(set->sectors, set->capacity * sizeof(*set->sectors));
  }
  set->sectors[set->count++] = sector;
}

static void sector_set_clear(struct sector_set *set) {
  free(set->sectors);
  memset(set, 0, sizeof(*set));
}

static int read_error_at(uint64_t addr) {
  return sector_set_has(&model.read_errors, (addr & ADDR_MASK) >> 8);
}

static int write_error_at(uint64_t addr) {
  return sector_set_has(&model.write_errors, (addr & ADDR_MASK) >> 8);
}

// ring

static uint64_t ring_start(void) { return (uint64_t)model.ring_base << 8; }

static uint64_t ring_bytes(void) { return (uint64_t)RECORD_BYTES << model.ring_size; }

static int in_ring(uint64_t addr) {
  return addr >= ring_start() && addr - ring_start() < ring_bytes();
}

static uint64_t ring_slot_addr(size_t n) {
  uint64_t slot = (uint64_t)n & ((1ULL << model.ring_size) - 1);
  return (ring_start() + slot * RECORD_BYTES) & ADDR_MASK;
}

// the oldest record of a ring slot that is not acknowledged yet. A host read
// of that slot returns the slot's contents before it or the record itself.
static struct record_entry *ring_slot_pending(uint64_t addr) {
  uint64_t slot_addr = addr & ~(uint64_t)(RECORD_BYTES - 1);
  for (size_t n = model.first_unacknowledged; n < model.record_count; n++) {
    struct record_entry *entry = &model.records[n];
    if (!entry->acknowledged && entry->record_addr == slot_addr) return entry;
  }
  return NULL;
}

// a record can be acknowledged before the host takes the b of its descriptor,
// so an acknowledgment ahead of the model waits for the record
static void record_acknowledge(size_t n) {
  if (n >= model.record_count) {
    if (model.early_ack_count == model.early_ack_capacity) {
      model.early_ack_capacity = model.early_ack_capacity ? model.early_ack_capacity * 2 : 16;
      model.early_acks = (size_t *)checked_realloc(
          model.early_acks, model.early_ack_capacity * sizeof(*model.early_acks));
    }
    model.early_acks[model.early_ack_count++] = n;
    return;
  }
  model.records[n].acknowledged = 1;
  while (model.first_unacknowledged < model.record_count &&
         model.records[model.first_unacknowledged].acknowledged)
    model.first_unacknowledged++;
}

// interrupt status

static void irq_reset(void) {
  for (int bit = 0; bit < IRQ_COUNT; bit++) {
    model.irq[bit].known = 1;
    model.irq[bit].value = 0;
    model.irq[bit].pending = 0;
    model.irq[bit].will_set = 0;
  }
}

static void irq_cause(int bit) {
  struct irq_bit *irq = &model.irq[bit];
  if (irq->known && irq->value) return;
  irq->known = 0;
  irq->pending = 1;
  irq->will_set = 1;
}

// a clear that may have come before or after a pending cause leaves the bit
// unknown until the next clear or cause
static void irq_clear(int bit) {
  struct irq_bit *irq = &model.irq[bit];
  if (irq->pending) {
    irq->known = 0;
    irq->will_set = 0;
  } else {
    irq->known = 1;
    irq->value = 0;
  }
}

static void irq_settle(void) {
  for (int bit = 0; bit < IRQ_COUNT; bit++) {
    struct irq_bit *irq = &model.irq[bit];
    if (!irq->pending) continue;
    if (irq->will_set) {
      irq->known = 1;
      irq->value = 1;
    }
    irq->pending = 0;
    irq->will_set = 0;
  }
}

static int in_aperture(uint64_t addr) {
  return addr >= model.aperture_base && addr - model.aperture_base < APERTURE_BYTES;
}

// registers

static uint32_t build_value(void) {
  return BUILD_VERSION | ((uint32_t)(model.fp_enable ? 1 : 0) << 8) |
         (((uint32_t)model.num_ports & 0xFF) << 16) | (((uint32_t)model.queue_depth & 0xFF) << 24);
}

static void registers_reset(void) {
  model.ctx_enable = 0;
  model.engine_read_tags = ENGINE_READ_TAGS_RESET;
  model.ring_base = 0;
  model.ring_size = 4;
  model.ring_consumer = 0;
  model.irq_enable = 0;
  memset(model.region_base, 0, sizeof(model.region_base));
  memset(model.region_limit, 0, sizeof(model.region_limit));
  memset(model.region_ctrl, 0, sizeof(model.region_ctrl));
  model.cancel_mode = 0;
  model.write_error_count = 0;
}

static int apb_mapped(uint32_t addr) {
  if (UNALIGNED_APB_IS_UNMAPPED && (addr & 3)) return 0;
  addr &= ~3u;
  switch (addr) {
    case REG_ID:
    case REG_BUILD:
    case REG_STATUS:
    case REG_CONTROL:
    case REG_CTX_ENABLE:
    case REG_ENGINE_READ_TAGS:
    case REG_RING_BASE:
    case REG_RING_SIZE:
    case REG_RING_PRODUCER:
    case REG_RING_CONSUMER:
    case REG_IRQ_STATUS:
    case REG_IRQ_ENABLE:
      return 1;
    default:
      break;
  }
  if (addr >= REG_COUNTER_FIRST && addr <= REG_COUNTER_LAST) return 1;
  return addr >= REG_REGION_FIRST && addr <= REG_REGION_LAST;
}

static int apb_read_only(uint32_t addr) {
  return addr == REG_ID || addr == REG_BUILD || addr == REG_STATUS || addr == REG_RING_PRODUCER ||
         (addr >= REG_COUNTER_FIRST && addr <= REG_COUNTER_LAST);
}

// descriptor decode and accept-time checks

static struct descriptor decode(const svBitVecVal *words) {
  struct descriptor d;
  d.opcode = words[0] & 0xFF;
  d.type = (words[0] >> 8) & 0xF;
  d.cond = (words[0] >> 12) & 0x7;
  d.b_scalar = (words[0] >> 15) & 0x1;
  d.ctx = (words[0] >> 16) & 0xF;
  d.sw_tag = words[1] & 0xFFFF;
  d.length = words[2];
  d.src_a = words_to_u64(words, 4);
  d.src_b = words_to_u64(words, 6);
  d.dst = words_to_u64(words, 8);
  d.scalar = words_to_u64(words, 10);
  return d;
}

static int is_move(uint32_t opcode) { return opcode == OP_COPY || opcode == OP_FILL; }

static int is_integer(uint32_t opcode) { return opcode >= OP_ADD && opcode <= OP_CMPSEL; }

static int is_fp(uint32_t opcode) { return opcode >= OP_FADD && opcode <= OP_FMA; }

static int uses_a(const struct descriptor *d) { return d->opcode != OP_FILL; }

static int uses_b(const struct descriptor *d) {
  return (is_integer(d->opcode) || is_fp(d->opcode)) && !d->b_scalar;
}

static int b_scalar_allowed(uint32_t opcode) {
  return (opcode >= OP_ADD && opcode <= OP_SRA) || (opcode >= OP_FADD && opcode <= OP_FMUL);
}

static int bad_operand_addr(uint64_t addr) { return (addr & 0xFF) != 0 || (addr >> 40) != 0; }

static int descriptor_invalid(const struct descriptor *d) {
  if (is_move(d->opcode)) {
    if (d->type > TYPE_F64) return 1;
  } else if (is_integer(d->opcode)) {
    if (d->type > TYPE_U64) return 1;
  } else if (is_fp(d->opcode)) {
    if (d->type != TYPE_F32 && d->type != TYPE_F64) return 1;
  } else {
    return 1;
  }
  if (d->opcode == OP_CMPSEL && d->cond > 5) return 1;
  if (d->b_scalar && !b_scalar_allowed(d->opcode)) return 1;
  if (d->length > MAX_LENGTH || d->length % mpim_element_bytes(d->type) != 0) return 1;
  if (uses_a(d) && bad_operand_addr(d->src_a)) return 1;
  if (uses_b(d) && bad_operand_addr(d->src_b)) return 1;
  return bad_operand_addr(d->dst);
}

static int region_grants(int index, uint32_t access, uint32_t ctx) {
  uint32_t ctrl = model.region_ctrl[index];
  return (ctrl & REGION_VALID) && (ctrl & access) && ((ctrl >> (16 + ctx)) & 1);
}

static int region_check(uint64_t addr, uint32_t length, uint32_t access, uint32_t ctx,
                        uint64_t *bad_sector) {
  uint64_t start = addr >> 8;
  uint64_t last = start + (length + SECTOR_BYTES - 1) / SECTOR_BYTES - 1;
  int contains_start = 0;
  uint64_t highest_limit = 0;
  for (int i = 0; i < REGION_COUNT; i++) {
    if (!region_grants(i, access, ctx)) continue;
    if (start < model.region_base[i] || start > model.region_limit[i]) continue;
    if (last <= model.region_limit[i]) return 1;
    if (!contains_start || model.region_limit[i] > highest_limit)
      highest_limit = model.region_limit[i];
    contains_start = 1;
  }
  *bad_sector = contains_start ? highest_limit + 1 : start;
  return 0;
}

static int lowest_error_sector(const struct sector_set *set, uint64_t addr, uint32_t length,
                               uint32_t *index, uint64_t *sector_addr) {
  uint32_t sectors = (length + SECTOR_BYTES - 1) / SECTOR_BYTES;
  for (uint32_t i = 0; i < sectors; i++) {
    uint64_t at = addr + (uint64_t)i * SECTOR_BYTES;
    if (sector_set_has(set, at >> 8)) {
      *index = i;
      *sector_addr = at & ADDR_MASK;
      return 1;
    }
  }
  return 0;
}

// command execution

static void load_source(uint64_t addr, uint32_t length, uint8_t *bytes, uint8_t *known) {
  mpim_image_load(addr, length, bytes, known);
  for (uint32_t i = 0; i < length; i++)
    if (in_ring((addr + i) & ADDR_MASK)) known[i] = 0;
}

static uint64_t load_element(const uint8_t *bytes, const uint8_t *known, uint32_t offset,
                             unsigned size, int *all_known) {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) {
    value |= (uint64_t)bytes[offset + i] << (8 * i);
    if (!known[offset + i]) *all_known = 0;
  }
  return value;
}

static void compute(const struct descriptor *d, uint32_t *flags) {
  unsigned size = mpim_element_bytes(d->type);
  uint64_t scalar = d->scalar & mpim_width_mask(size);
  for (uint32_t offset = 0; offset < d->length; offset += size) {
    int all_known = 1;
    uint64_t a = 0;
    uint64_t b = scalar;
    uint64_t result;
    if (uses_a(d)) a = load_element(a_bytes, a_known, offset, size, &all_known);
    if (uses_b(d)) b = load_element(b_bytes, b_known, offset, size, &all_known);
    if (d->opcode == OP_COPY)
      result = a;
    else if (d->opcode == OP_FILL)
      result = scalar;
    else if (is_integer(d->opcode))
      result = mpim_integer_op(d->opcode, d->type, d->cond, a, b, scalar);
    else if (d->type == TYPE_F32)
      result = mpim_f32_op(d->opcode, (uint32_t)a, (uint32_t)b, (uint32_t)scalar, flags);
    else
      result = mpim_f64_op(d->opcode, a, b, scalar, flags);
    for (unsigned i = 0; i < size; i++) {
      result_bytes[offset + i] = (uint8_t)(result >> (8 * i));
      if (d->opcode == OP_COPY)
        result_known[offset + i] = a_known[offset + i];
      else
        result_known[offset + i] = (uint8_t)all_known;
    }
  }
}

static void execute(const struct descriptor *d, struct outcome *out) {
  uint64_t sector_addr;

  if (d->length == 0) return;

  // the failing sector with the lowest offset, source a first at equal offsets
  uint32_t a_index = 0, b_index = 0;
  uint64_t a_addr = 0, b_addr = 0;
  int a_bad = uses_a(d) && lowest_error_sector(&model.read_errors, d->src_a, d->length, &a_index,
                                               &a_addr);
  int b_bad = uses_b(d) && lowest_error_sector(&model.read_errors, d->src_b, d->length, &b_index,
                                               &b_addr);
  if (a_bad && (!b_bad || a_index <= b_index)) {
    out->status = STATUS_READ_ERROR;
    out->fault_operand = OPERAND_A;
    out->fault_addr = a_addr;
    return;
  }
  if (b_bad) {
    out->status = STATUS_READ_ERROR;
    out->fault_operand = OPERAND_B;
    out->fault_addr = b_addr;
    return;
  }

  if (uses_a(d)) load_source(d->src_a, d->length, a_bytes, a_known);
  if (uses_b(d)) load_source(d->src_b, d->length, b_bytes, b_known);

  mpim_fp_begin();
  compute(d, &out->flags);
  out->flags |= mpim_fp_end();

  for (uint32_t i = 0; i < d->length; i++)
    if (in_ring((d->dst + i) & ADDR_MASK)) result_known[i] = 0;
  mpim_image_load(d->dst, d->length, undo_bytes, undo_known);
  model.undo_valid = 1;
  model.undo_dst = d->dst;
  model.undo_length = d->length;
  mpim_image_store(d->dst, d->length, result_bytes, result_known);

  if (lowest_error_sector(&model.write_errors, d->dst, d->length, &a_index, &sector_addr)) {
    out->status = STATUS_WRITE_ERROR;
    out->fault_operand = OPERAND_DST;
    out->fault_addr = sector_addr;
    uint32_t sectors = (d->length + SECTOR_BYTES - 1) / SECTOR_BYTES;
    for (uint32_t i = 0; i < sectors; i++) {
      uint64_t at = d->dst + (uint64_t)i * SECTOR_BYTES;
      if (!write_error_at(at)) continue;
      uint32_t remaining = d->length - i * SECTOR_BYTES;
      if (WRITE_ERROR_POISONS_SECTOR || remaining > SECTOR_BYTES) remaining = SECTOR_BYTES;
      mpim_image_forget(at, remaining);
    }
  }
}

static int region_fault(const struct descriptor *d, struct outcome *out) {
  uint64_t bad_sector;
  if (d->length == 0) return 0;
  if (uses_a(d) && !region_check(d->src_a, d->length, REGION_READ, d->ctx, &bad_sector))
    out->fault_operand = OPERAND_A;
  else if (uses_b(d) && !region_check(d->src_b, d->length, REGION_READ, d->ctx, &bad_sector))
    out->fault_operand = OPERAND_B;
  else if (!region_check(d->dst, d->length, REGION_WRITE, d->ctx, &bad_sector))
    out->fault_operand = OPERAND_DST;
  else
    return 0;
  out->fault_addr = (bad_sector << 8) & ADDR_MASK;
  return 1;
}

static int is_fault(uint32_t status) {
  return status == STATUS_INVALID || status == STATUS_UNSUPPORTED ||
         status == STATUS_REGION_FAULT || status == STATUS_READ_ERROR;
}

static struct outcome evaluate(const struct descriptor *d) {
  struct outcome out = {STATUS_OK, 0, OPERAND_NONE, 0};
  if (model.cancel_mode)
    out.status = STATUS_CANCELLED;
  else if (!((model.ctx_enable >> d->ctx) & 1))
    out.status = STATUS_CONTEXT_DISABLED;
  else if (descriptor_invalid(d))
    out.status = STATUS_INVALID;
  else if (is_fp(d->opcode) && !model.fp_enable)
    out.status = STATUS_UNSUPPORTED;
  else if (region_fault(d, &out))
    out.status = STATUS_REGION_FAULT;
  else
    execute(d, &out);
  if (FLAGS_ONLY_WHEN_EXECUTED && out.status != STATUS_OK && out.status != STATUS_WRITE_ERROR)
    out.flags = 0;
  return out;
}

// completion records

static void record_append(const struct descriptor *d, const struct outcome *out) {
  struct record_entry *entry;
  if (model.record_count == model.record_capacity) {
    model.record_capacity = model.record_capacity ? model.record_capacity * 2 : 256;
    model.records = (struct record_entry *)checked_realloc(
        model.records, model.record_capacity * sizeof(*model.records));
  }
  entry = &model.records[model.record_count];
  memset(entry, 0, sizeof(*entry));
  entry->words[0] = (uint32_t)model.record_count;
  entry->words[1] = d->sw_tag | (d->ctx << 16) | (out->status << 20) | (out->flags << 24) |
                    (out->fault_operand << 28);
  entry->words[2] = (uint32_t)out->fault_addr;
  entry->words[3] = (uint32_t)(out->fault_addr >> 32) & 0xFF;
  entry->record_addr = ring_slot_addr(model.record_count);
  entry->dst = d->dst;
  entry->written_bytes =
      (out->status == STATUS_OK || out->status == STATUS_WRITE_ERROR) ? d->length : 0;

  for (int i = 0; i < RECORD_BYTES; i++) {
    uint8_t value = (uint8_t)(entry->words[i >> 2] >> ((i & 3) * 8));
    entry->prior[i] = mpim_image_read(entry->record_addr + i, &entry->prior_known[i]);
    mpim_image_write(entry->record_addr + i, value, !write_error_at(entry->record_addr));
  }
  model.record_count++;
  for (size_t i = 0; i < model.early_ack_count; i++) {
    if (model.early_acks[i] != model.record_count - 1) continue;
    model.early_acks[i] = model.early_acks[--model.early_ack_count];
    record_acknowledge(model.record_count - 1);
    break;
  }

  irq_cause(IRQ_COMPLETION);
  if (is_fault(out->status)) irq_cause(IRQ_FAULT);
  if (out->status == STATUS_WRITE_ERROR) {
    irq_cause(IRQ_WRITE_ERROR);
    model.write_error_count++;
  }
  if (write_error_at(entry->record_addr)) {
    irq_cause(IRQ_WRITE_ERROR);
    model.write_error_count++;
  }
}

// dpi entry points

void mpim_model_init(int num_ports, int queue_depth, int fp_enable,
                     const svBitVecVal *aperture_base) {
  mpim_image_clear();
  sector_set_clear(&model.read_errors);
  sector_set_clear(&model.write_errors);
  free(model.records);
  model.records = NULL;
  model.record_capacity = 0;
  model.record_count = 0;
  model.first_unacknowledged = 0;
  model.early_ack_count = 0;
  model.num_ports = num_ports;
  model.queue_depth = queue_depth;
  model.fp_enable = fp_enable;
  model.aperture_base = vec_addr(aperture_base);
  registers_reset();
  irq_reset();
}

// commands whose records were not acknowledged before the reset may have
// written any part of their destination and ring slot, so those bytes
// become unpredictable.
void mpim_model_reset(void) {
  for (size_t n = model.first_unacknowledged; n < model.record_count; n++) {
    const struct record_entry *entry = &model.records[n];
    if (entry->acknowledged) continue;
    mpim_image_forget(entry->dst, entry->written_bytes);
    mpim_image_forget(entry->record_addr, RECORD_BYTES);
  }
  model.record_count = 0;
  model.first_unacknowledged = 0;
  model.early_ack_count = 0;
  registers_reset();
  irq_reset();
}

void mpim_model_mem_preload(const svBitVecVal *addr, const svBitVecVal *data) {
  uint64_t base = vec_addr(addr) & ~(uint64_t)(RECORD_BYTES - 1);
  for (int i = 0; i < 32; i++) mpim_image_write(base + i, (uint8_t)vec_byte(data, i), 1);
}

void mpim_model_mem_expect(const svBitVecVal *addr, svBitVecVal *data, svBitVecVal *known) {
  uint64_t base = vec_addr(addr) & ~(uint64_t)(RECORD_BYTES - 1);
  memset(data, 0, 32);
  known[0] = 0;
  for (int i = 0; i < 32; i++) {
    uint8_t byte_known;
    uint8_t value = mpim_image_read(base + i, &byte_known);
    data[i >> 2] |= (svBitVecVal)value << ((i & 3) * 8);
    known[0] |= (svBitVecVal)byte_known << i;
  }
}

void mpim_model_mem_forget(const svBitVecVal *addr, int bytes) {
  if (bytes > 0) mpim_image_forget(vec_addr(addr), (uint64_t)bytes);
}

void mpim_model_host_write(const svBitVecVal *addr, const svBitVecVal *data,
                           const svBitVecVal *strb) {
  uint64_t base = vec_addr(addr) & ~63ULL;
  if (in_aperture(base)) return;
  struct record_entry *pending = NULL;
  for (int i = 0; i < 64; i++) {
    if (i % RECORD_BYTES == 0) pending = ring_slot_pending(base + i);
    if (!vec_bit(strb, i)) continue;
    if (pending != NULL) {
      // a host write and a record write to one slot meet in no specified order
      pending->prior_known[(base + i) & (RECORD_BYTES - 1)] = 0;
      mpim_image_write(base + i, (uint8_t)vec_byte(data, i), 0);
      continue;
    }
    mpim_image_write(base + i, (uint8_t)vec_byte(data, i), !write_error_at(base + i));
  }
}

int mpim_model_host_read_expect(const svBitVecVal *addr, svBitVecVal *data, svBitVecVal *known) {
  uint64_t base = vec_addr(addr) & ~63ULL;
  int error = 0;
  memset(data, 0, 64);
  known[0] = 0;
  known[1] = 0;
  struct record_entry *pending = NULL;
  if (in_aperture(base)) return 2;
  for (int i = 0; i < 64; i++) {
    uint64_t at = base + i;
    uint8_t byte_known;
    uint8_t value = mpim_image_read(at, &byte_known);
    if (i % RECORD_BYTES == 0) pending = ring_slot_pending(at);
    if (pending != NULL) {
      value = pending->prior[at & (RECORD_BYTES - 1)];
      byte_known = pending->prior_known[at & (RECORD_BYTES - 1)];
    }
    if (read_error_at(at)) {
      error = 1;
      byte_known = 0;
    }
    data[i >> 2] |= (svBitVecVal)value << ((i & 3) * 8);
    known[i >> 5] |= (svBitVecVal)byte_known << (i & 31);
  }
  return error ? 2 : 0;
}

// the other outcome of a ring slot read while its record is being written.
// Returns 1 when some byte of the beat has one, with the whole beat in data.
int mpim_model_host_read_alternative(const svBitVecVal *addr, svBitVecVal *data,
                                     svBitVecVal *known) {
  uint64_t base = vec_addr(addr) & ~63ULL;
  int found = 0;
  struct record_entry *pending = NULL;
  mpim_model_host_read_expect(addr, data, known);
  if (in_aperture(base)) return 0;
  for (int i = 0; i < 64; i++) {
    uint64_t at = base + i;
    uint8_t value;
    uint8_t byte_known;
    if (i % RECORD_BYTES == 0) pending = ring_slot_pending(at);
    if (pending == NULL) continue;
    found = 1;
    value = (uint8_t)(pending->words[(at & (RECORD_BYTES - 1)) >> 2] >> ((at & 3) * 8));
    byte_known = !write_error_at(at) && !read_error_at(at);
    data[i >> 2] &= ~((svBitVecVal)0xFF << ((i & 3) * 8));
    data[i >> 2] |= (svBitVecVal)value << ((i & 3) * 8);
    known[i >> 5] &= ~((svBitVecVal)1 << (i & 31));
    known[i >> 5] |= (svBitVecVal)byte_known << (i & 31);
  }
  return found;
}

// the oldest record that a host read of this ring slot may return: the
// slot's pending record, or else the next one to be issued to it. Later
// records of the slot can be written while the read is outstanding, once
// RING_CONSUMER moves on, so a read may also return any of them. Returns -1
// outside the ring.
int mpim_model_ring_slot_first(const svBitVecVal *addr) {
  uint64_t at = vec_addr(addr);
  struct record_entry *pending;
  size_t slot;
  size_t slots = (size_t)1 << model.ring_size;
  if (!in_ring(at)) return -1;
  pending = ring_slot_pending(at);
  if (pending != NULL) return (int)(pending - model.records);
  slot = (size_t)((at - ring_start()) / RECORD_BYTES);
  return (int)(model.record_count + ((slot - model.record_count) & (slots - 1)));
}

void mpim_model_host_read(const svBitVecVal *addr, svBitVecVal *data) {
  svBitVecVal known[2];
  mpim_model_host_read_expect(addr, data, known);
}

int mpim_model_descriptor(const svBitVecVal *desc, int accepted) {
  struct descriptor d;
  struct outcome out;
  if (!accepted) {
    irq_cause(IRQ_REFUSED);
    return -1;
  }
  d = decode(desc);
  model.undo_valid = 0;
  out = evaluate(&d);
  if (is_fault(out.status)) model.cancel_mode = 1;
  record_append(&d, &out);
  return (int)out.status;
}

int mpim_model_apb_write_expect(int addr, int data, int strb) {
  uint32_t offset = (uint32_t)addr & REG_ADDR_MASK;
  if (!apb_mapped(offset) || (strb & 0xF) != 0xF) return APB_SLVERR;
  if (READ_ONLY_WRITE_SLVERR && apb_read_only(offset)) return APB_SLVERR;
  if (offset == REG_RING_SIZE && (uint32_t)data > MAX_RING_SIZE) return APB_SLVERR;
  if (offset == REG_ENGINE_READ_TAGS && ((uint32_t)data < 1 || (uint32_t)data > ENGINE_READ_TAGS_MAX))
    return APB_SLVERR;
  return APB_VALUE;
}

void mpim_model_apb_write(int addr, int data) {
  uint32_t offset = (uint32_t)addr & REG_ADDR_MASK;
  uint32_t value = (uint32_t)data;
  if (mpim_model_apb_write_expect(addr, data, 0xF) != APB_VALUE) return;
  if (offset >= REG_REGION_FIRST && offset <= REG_REGION_LAST) {
    int index = (int)((offset - REG_REGION_FIRST) >> 4);
    switch ((offset >> 2) & 3) {
      case 0: model.region_base[index] = value; break;
      case 1: model.region_limit[index] = value; break;
      case 2: model.region_ctrl[index] = value & REGION_CTRL_MASK; break;
      default: break;
    }
    return;
  }
  switch (offset) {
    case REG_CONTROL:
      if (value & 1) model.cancel_mode = 0;
      if (value & 2) model.write_error_count = 0;
      break;
    case REG_CTX_ENABLE: model.ctx_enable = value & CTX_ENABLE_MASK; break;
    case REG_ENGINE_READ_TAGS: model.engine_read_tags = value; break;
    case REG_RING_BASE: model.ring_base = value; break;
    case REG_RING_SIZE: model.ring_size = value & RING_SIZE_MASK; break;
    case REG_RING_CONSUMER: model.ring_consumer = value; break;
    case REG_IRQ_STATUS:
      for (int bit = 0; bit < IRQ_COUNT; bit++)
        if ((value >> bit) & 1) irq_clear(bit);
      break;
    case REG_IRQ_ENABLE: model.irq_enable = value & IRQ_ENABLE_MASK; break;
    default: break;
  }
}

int mpim_model_apb_read_expect(int addr, int *data) {
  uint32_t offset = (uint32_t)addr & REG_ADDR_MASK;
  uint32_t value = 0;
  *data = 0;
  if (!apb_mapped(offset)) return APB_SLVERR;
  if (offset >= REG_REGION_FIRST && offset <= REG_REGION_LAST) {
    int index = (int)((offset - REG_REGION_FIRST) >> 4);
    switch ((offset >> 2) & 3) {
      case 0: value = model.region_base[index]; break;
      case 1: value = model.region_limit[index]; break;
      case 2: value = model.region_ctrl[index]; break;
      default: value = 0; break;
    }
    *data = (int)value;
    return APB_VALUE;
  }
  switch (offset) {
    case REG_ID: value = ID_VALUE; break;
    case REG_BUILD: value = build_value(); break;
    case REG_CONTROL: value = 0; break;
    case REG_CTX_ENABLE: value = model.ctx_enable; break;
    case REG_ENGINE_READ_TAGS: value = model.engine_read_tags; break;
    case REG_RING_BASE: value = model.ring_base; break;
    case REG_RING_SIZE: value = model.ring_size; break;
    case REG_RING_CONSUMER: value = model.ring_consumer; break;
    case REG_IRQ_ENABLE: value = model.irq_enable; break;
    case REG_IRQ_STATUS:
      for (int bit = 0; bit < IRQ_COUNT; bit++) {
        if (!model.irq[bit].known) return APB_TIMING;
        value |= (uint32_t)model.irq[bit].value << bit;
      }
      break;
    default: return APB_TIMING;
  }
  *data = (int)value;
  return APB_VALUE;
}

int mpim_model_record_count(void) { return (int)model.record_count; }

// WRITE_ERRORS once every record issued so far is acknowledged
long long mpim_model_write_errors(void) { return (long long)model.write_error_count; }

void mpim_model_record(int n, svBitVecVal *rec) {
  memset(rec, 0, RECORD_BYTES);
  if (n < 0 || (size_t)n >= model.record_count) return;
  memcpy(rec, model.records[n].words, RECORD_BYTES);
}

void mpim_model_records_acknowledged(int producer) {
  if (producer < 0) return;
  if ((size_t)producer > model.record_count) producer = (int)model.record_count;
  for (size_t n = model.first_unacknowledged; n < (size_t)producer; n++) record_acknowledge(n);
}

void mpim_model_record_acknowledged(int n) {
  if (n >= 0) record_acknowledge((size_t)n);
}

void mpim_model_settle(void) { irq_settle(); }

void mpim_model_inject_error(const svBitVecVal *sector_addr, int on_write) {
  sector_set_add(on_write ? &model.write_errors : &model.read_errors, sector_addr[0]);
}

// the other free outcome of the newest command: its read of a sector that a
// queued command writes got the injected error, so it faulted and wrote nothing
int mpim_model_take_read_error(int n, int operand, const svBitVecVal *sector_addr) {
  struct record_entry *entry;
  uint64_t addr = vec_addr(sector_addr) & ~(uint64_t)(SECTOR_BYTES - 1);
  if (n < 0 || (size_t)n + 1 != model.record_count) return 0;
  entry = &model.records[n];
  if (((entry->words[1] >> 20) & 0xF) != STATUS_OK) return 0;
  if (model.undo_valid) {
    mpim_image_store(model.undo_dst, model.undo_length, undo_bytes, undo_known);
    model.undo_valid = 0;
  }
  entry->words[1] = (entry->words[1] & 0x000FFFFFu) | ((uint32_t)STATUS_READ_ERROR << 20) |
                    ((uint32_t)operand << 28);
  entry->words[2] = (uint32_t)addr;
  entry->words[3] = (uint32_t)(addr >> 32) & 0xFF;
  entry->written_bytes = 0;
  for (int i = 0; i < RECORD_BYTES; i++) {
    uint8_t value = (uint8_t)(entry->words[i >> 2] >> ((i & 3) * 8));
    mpim_image_write(entry->record_addr + i, value, !write_error_at(entry->record_addr));
  }
  model.cancel_mode = 1;
  irq_cause(IRQ_FAULT);
  return 1;
}
