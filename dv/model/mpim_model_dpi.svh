`ifndef MPIM_MODEL_DPI_SVH
`define MPIM_MODEL_DPI_SVH

import "DPI-C" function void mpim_model_init(
  input int num_ports,
  input int queue_depth,
  input int fp_enable,
  input bit [39:0] aperture_base
);
import "DPI-C" function void mpim_model_reset();

import "DPI-C" function void mpim_model_mem_preload(
  input bit [ 39:0] addr,
  input bit [255:0] data
);
import "DPI-C" function void mpim_model_mem_expect(
  input  bit [ 39:0] addr,
  output bit [255:0] data,
  output bit [ 31:0] known
);
import "DPI-C" function void mpim_model_mem_forget(
  input bit [39:0] addr,
  input int bytes
);

import "DPI-C" function void mpim_model_host_write(
  input bit [ 39:0] addr,
  input bit [511:0] data,
  input bit [ 63:0] strb
);
import "DPI-C" function void mpim_model_host_read(
  input  bit [ 39:0] addr,
  output bit [511:0] data
);
import "DPI-C" function int mpim_model_host_read_expect(
  input  bit [ 39:0] addr,
  output bit [511:0] data,
  output bit [ 63:0] known
);
import "DPI-C" function int mpim_model_host_read_alternative(
  input  bit [ 39:0] addr,
  output bit [511:0] data,
  output bit [ 63:0] known
);
import "DPI-C" function int mpim_model_ring_slot_first(input bit [39:0] addr);

import "DPI-C" function int mpim_model_descriptor(
  input bit [511:0] desc,
  input int accepted
);

import "DPI-C" function void mpim_model_apb_write(
  input int addr,
  input int data
);
import "DPI-C" function int mpim_model_apb_write_expect(
  input int addr,
  input int data,
  input int strb
);
import "DPI-C" function int mpim_model_apb_read_expect(
  input  int addr,
  output int data
);

import "DPI-C" function int mpim_model_record_count();
import "DPI-C" function longint mpim_model_write_errors();
import "DPI-C" function void mpim_model_record(
  input int n,
  output bit [255:0] rec
);
import "DPI-C" function void mpim_model_records_acknowledged(input int producer);
import "DPI-C" function void mpim_model_record_acknowledged(input int n);
import "DPI-C" function void mpim_model_settle();

import "DPI-C" function void mpim_model_inject_error(
  input bit [31:0] sector_addr,
  input int on_write
);
import "DPI-C" function int mpim_model_take_read_error(
  input int n,
  input int operand,
  input bit [39:0] sector_addr
);

`endif
