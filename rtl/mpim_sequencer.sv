module mpim_sequencer
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter bit FpEnable = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // descriptors from the host port
  input  logic        host_seq_desc_valid_i,
  input  descriptor_t host_seq_desc_i,
  output logic        seq_host_desc_ready_o,

  // registers
  input  region_t [NumRegions-1:0] regs_seq_regions_i,
  input  logic    [NumCtx-1:0]     regs_seq_ctx_enable_i,
  input  sector_addr_t             regs_seq_ring_base_i,
  input  logic    [4:0]            regs_seq_ring_size_log2_i,
  input  logic    [31:0]           regs_seq_ring_consumer_i,
  input  logic                     regs_seq_halt_clear_i,
  output logic    [31:0]           seq_regs_ring_producer_o,
  output logic                     seq_regs_halted_o,
  output logic                     seq_regs_busy_o,
  output logic    [CmdPtrW-1:0]    seq_regs_free_entries_o,
  output logic                     seq_regs_ring_wait_o,
  output logic                     seq_regs_record_posted_o,
  output logic                     seq_regs_fault_taken_o,
  output logic                     seq_regs_cancelled_o,
  output logic                     seq_regs_write_error_o,

  // command table
  output cmd_info_t [QueueDepth-1:0] seq_cmd_table_o,
  output cmd_ptr_t                   seq_head_ptr_o,
  output cmd_ptr_t                   seq_tail_ptr_o,
  output cmd_ptr_t                   seq_release_ptr_o,
  output logic      [QueueDepth-1:0] seq_data_complete_o,

  // progress from the units
  input  logic      [QueueDepth-1:0] fetch_seq_src_done_i,
  input  read_err_t [QueueDepth-1:0] fetch_seq_read_err_i,
  input  logic      [QueueDepth-1:0] wb_seq_write_done_i,
  input  write_err_t [QueueDepth-1:0] wb_seq_write_err_i,
  input  logic                       lanes_seq_flags_valid_i,
  input  cmd_idx_t                   lanes_seq_flags_cmd_i,
  input  fp_flags_t                  lanes_seq_flags_i,

  // completion records
  output logic        [NumPorts-1:0] seq_vp_rec_valid_o,
  output record_req_t                seq_vp_rec_o,
  input  logic        [NumPorts-1:0] vp_seq_rec_ready_i,
  input  logic        [NumPorts-1:0] vp_seq_rec_done_valid_i,
  input  record_rsp_t [NumPorts-1:0] vp_seq_rec_done_i
);

endmodule
