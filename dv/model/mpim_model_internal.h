#ifndef MPIM_MODEL_INTERNAL_H
#define MPIM_MODEL_INTERNAL_H

#include <stddef.h>
#include <stdint.h>

#define SECTOR_BYTES 256
#define ADDR_MASK 0xFFFFFFFFFFULL

enum opcode {
  OP_COPY = 0x01,
  OP_FILL = 0x02,
  OP_ADD = 0x10,
  OP_SUB = 0x11,
  OP_MIN = 0x12,
  OP_MAX = 0x13,
  OP_AND = 0x14,
  OP_OR = 0x15,
  OP_XOR = 0x16,
  OP_SLL = 0x17,
  OP_SRL = 0x18,
  OP_SRA = 0x19,
  OP_CMPSEL = 0x1A,
  OP_FADD = 0x20,
  OP_FSUB = 0x21,
  OP_FMUL = 0x22,
  OP_FMA = 0x23
};

enum element_type { TYPE_I32, TYPE_U32, TYPE_I64, TYPE_U64, TYPE_F32, TYPE_F64 };

enum flag { FLAG_NX = 1, FLAG_UF = 2, FLAG_OF = 4, FLAG_NV = 8 };

uint8_t mpim_image_read(uint64_t addr, uint8_t *known);
void mpim_image_write(uint64_t addr, uint8_t value, int known);
void mpim_image_forget(uint64_t addr, uint64_t bytes);
void mpim_image_clear(void);
void mpim_image_load(uint64_t addr, uint32_t length, uint8_t *bytes, uint8_t *known);
void mpim_image_store(uint64_t addr, uint32_t length, const uint8_t *bytes, const uint8_t *known);

unsigned mpim_element_bytes(uint32_t type);
uint64_t mpim_width_mask(unsigned bytes);
uint64_t mpim_integer_op(uint32_t opcode, uint32_t type, uint32_t cond, uint64_t a, uint64_t b,
                    uint64_t s);
void mpim_fp_begin(void);
uint32_t mpim_fp_end(void);
uint64_t mpim_f32_op(uint32_t opcode, uint32_t a_bits, uint32_t b_bits, uint32_t s_bits,
                uint32_t *flags);
uint64_t mpim_f64_op(uint32_t opcode, uint64_t a_bits, uint64_t b_bits, uint64_t s_bits,
                uint32_t *flags);

#endif
