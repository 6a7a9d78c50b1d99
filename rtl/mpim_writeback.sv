module mpim_writeback
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth
) (
  input  logic clk_i,
  input  logic rst_ni,

  // command table and release frontier
  input  cmd_info_t  [QueueDepth-1:0] seq_cmd_table_i,
  input  cmd_ptr_t                    seq_head_ptr_i,
  input  cmd_ptr_t                    seq_tail_ptr_i,
  input  cmd_ptr_t                    seq_release_ptr_i,
  output logic       [QueueDepth-1:0] wb_seq_write_done_o,
  output write_err_t [QueueDepth-1:0] wb_seq_write_err_o,

  // operand buffer
  output logic             [NumPorts-1:0] wb_opbuf_lookup_valid_o,
  output slot_lookup_t     [NumPorts-1:0] wb_opbuf_lookup_o,
  input  logic             [NumPorts-1:0] opbuf_wb_lookup_ready_i,
  input  logic             [NumPorts-1:0] opbuf_wb_lookup_rsp_valid_i,
  input  slot_lookup_rsp_t [NumPorts-1:0] opbuf_wb_lookup_rsp_i,
  output logic             [NumPorts-1:0] wb_opbuf_rd_valid_o,
  output buf_rreq_t        [NumPorts-1:0] wb_opbuf_rd_o,
  input  logic             [NumPorts-1:0] opbuf_wb_rd_ready_i,
  input  logic             [NumPorts-1:0] opbuf_wb_rd_valid_i,
  input  beat_data_t       [NumPorts-1:0] opbuf_wb_rd_data_i,

  // sector writes to the vault ports
  output logic         [NumPorts-1:0] wb_vp_aw_valid_o,
  output sector_addr_t [NumPorts-1:0] wb_vp_aw_o,
  input  logic         [NumPorts-1:0] vp_wb_aw_ready_i,
  output logic         [NumPorts-1:0] wb_vp_w_valid_o,
  output vault_w_t     [NumPorts-1:0] wb_vp_w_o,
  input  logic         [NumPorts-1:0] vp_wb_w_ready_i,
  input  logic         [NumPorts-1:0] vp_wb_b_valid_i,
  input  logic         [NumPorts-1:0] vp_wb_b_err_i,

  // activity for the counters
  output logic wb_regs_stall_o
);

endmodule
