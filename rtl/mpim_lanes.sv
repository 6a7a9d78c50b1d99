module mpim_lanes
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter bit FpEnable = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // command table
  input  cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input  cmd_ptr_t                   seq_head_ptr_i,
  input  cmd_ptr_t                   seq_tail_ptr_i,

  // operand buffer
  output logic             [1:0] lanes_opbuf_lookup_valid_o,
  output slot_lookup_t     [1:0] lanes_opbuf_lookup_o,
  input  logic             [1:0] opbuf_lanes_lookup_ready_i,
  input  logic             [1:0] opbuf_lanes_lookup_rsp_valid_i,
  input  slot_lookup_rsp_t [1:0] opbuf_lanes_lookup_rsp_i,

  output logic       [2*NumLaneSlices-1:0] lanes_opbuf_rd_valid_o,
  output buf_rreq_t  [2*NumLaneSlices-1:0] lanes_opbuf_rd_o,
  input  logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_ready_i,
  input  logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_valid_i,
  input  beat_data_t [2*NumLaneSlices-1:0] opbuf_lanes_rd_data_i,

  output logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_o,
  output buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_o,
  input  logic      [NumLaneSlices-1:0] opbuf_lanes_wr_ready_i,

  output logic      lanes_opbuf_result_ready_valid_o,
  output slot_ref_t lanes_opbuf_result_ready_o,

  // sticky flags per command
  output logic      lanes_seq_flags_valid_o,
  output cmd_idx_t  lanes_seq_flags_cmd_o,
  output fp_flags_t lanes_seq_flags_o,

  // activity for the counters
  output logic lanes_regs_active_o,
  output logic lanes_regs_operand_wait_o
);

endmodule
