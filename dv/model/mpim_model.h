#ifndef MPIM_MODEL_H
#define MPIM_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void mpim_model_init(int num_ports, int queue_depth, int fp_enable,
                     const svBitVecVal *aperture_base);
void mpim_model_reset(void);

void mpim_model_mem_preload(const svBitVecVal *addr, const svBitVecVal *data);
void mpim_model_mem_expect(const svBitVecVal *addr, svBitVecVal *data, svBitVecVal *known);
void mpim_model_mem_forget(const svBitVecVal *addr, int bytes);

void mpim_model_host_write(const svBitVecVal *addr, const svBitVecVal *data,
                           const svBitVecVal *strb);
void mpim_model_host_read(const svBitVecVal *addr, svBitVecVal *data);
int mpim_model_host_read_expect(const svBitVecVal *addr, svBitVecVal *data, svBitVecVal *known);
int mpim_model_host_read_alternative(const svBitVecVal *addr, svBitVecVal *data,
                                     svBitVecVal *known);
int mpim_model_ring_slot_first(const svBitVecVal *addr);

int mpim_model_descriptor(const svBitVecVal *desc, int accepted);

void mpim_model_apb_write(int addr, int data);
int mpim_model_apb_write_expect(int addr, int data, int strb);
int mpim_model_apb_read_expect(int addr, int *data);

int mpim_model_record_count(void);
long long mpim_model_write_errors(void);
void mpim_model_record(int n, svBitVecVal *rec);
void mpim_model_records_acknowledged(int producer);
void mpim_model_record_acknowledged(int n);
void mpim_model_settle(void);

void mpim_model_inject_error(const svBitVecVal *sector_addr, int on_write);
int mpim_model_take_read_error(int n, int operand, const svBitVecVal *sector_addr);

#ifdef __cplusplus
}
#endif

#endif
