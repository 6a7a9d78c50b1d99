module mpim_fetch
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned EngineReadTags = DefEngineReadTags
) (
  input  logic clk_i,
  input  logic rst_ni,

  // command table
  input  cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input  cmd_ptr_t                   seq_head_ptr_i,
  input  cmd_ptr_t                   seq_tail_ptr_i,
  output logic      [QueueDepth-1:0] fetch_seq_src_done_o,
  output read_err_t [QueueDepth-1:0] fetch_seq_read_err_o,

  // sector reads
  output logic          [NumPorts-1:0] fetch_vp_ar_valid_o,
  output engine_rreq_t  [NumPorts-1:0] fetch_vp_ar_o,
  input  logic          [NumPorts-1:0] vp_fetch_ar_ready_i,
  input  logic          [NumPorts-1:0] vp_fetch_r_valid_i,
  input  engine_rdata_t [NumPorts-1:0] vp_fetch_r_i,

  // slot allocation and fills
  output logic        [NumPorts-1:0] fetch_opbuf_alloc_valid_o,
  output slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc_o,
  input  logic        [NumPorts-1:0] opbuf_fetch_alloc_ready_i,
  input  slot_idx_t   [NumPorts-1:0] opbuf_fetch_alloc_slot_i,
  output logic        [NumPorts-1:0] fetch_opbuf_fill_valid_o,
  output slot_fill_t  [NumPorts-1:0] fetch_opbuf_fill_o,

  // stall indications for the counters
  output logic fetch_regs_tag_stall_o,
  output logic fetch_regs_slot_stall_o
);

endmodule
