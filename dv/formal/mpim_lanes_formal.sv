module mpim_lanes_formal
  import mpim_pkg::*;
#(
    parameter  int unsigned NumPorts   = DefNumPorts,
    parameter  int unsigned QueueDepth = DefQueueDepth,
    localparam int unsigned DoneDelay  = LookupLatency
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
    input cmd_ptr_t                   seq_head_ptr_i,
    input cmd_ptr_t                   seq_tail_ptr_i,

    output logic             [1:0] lanes_opbuf_lookup_valid_o,
    output slot_lookup_t     [1:0] lanes_opbuf_lookup_o,
    input  logic             [1:0] opbuf_lanes_lookup_ready_i,
    input  logic             [1:0] opbuf_lanes_lookup_rsp_valid_i,
    input  slot_lookup_rsp_t [1:0] opbuf_lanes_lookup_rsp_i,

    output logic       [2*NumLaneSlices-1:0] lanes_opbuf_rd_valid_o,
    output buf_rreq_t  [2*NumLaneSlices-1:0] lanes_opbuf_rd_o,
    output lane_read_key_t [2*NumLaneSlices-1:0] lanes_opbuf_rd_key_o,
    input  logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_valid_i,
    input  beat_data_t [2*NumLaneSlices-1:0] opbuf_lanes_rd_data_i,

    output logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_o,
    output buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_o,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      lanes_opbuf_result_ready_valid_o,
    output slot_ref_t lanes_opbuf_result_ready_o,

    output logic      lanes_seq_flags_valid_o,
    output cmd_idx_t  lanes_seq_flags_cmd_o,
    output fp_flags_t lanes_seq_flags_o,

    output logic lanes_regs_active_o,
    output logic lanes_regs_operand_wait_o,

    output cmd_ptr_t lanes_seq_done_ptr_o
);

  // COPY and FILL pass the lanes at once, so the lanes touch no slot and only the done
  // pointer follows the tail, late by the lookup latency as in the lanes
  cmd_ptr_t [DoneDelay-1:0] done_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ptr_q <= '0;
    end else begin
      done_ptr_q[0] <= seq_tail_ptr_i;
      for (int stage = 1; stage < DoneDelay; stage++) begin
        done_ptr_q[stage] <= done_ptr_q[stage-1];
      end
    end
  end

  assign lanes_seq_done_ptr_o = done_ptr_q[DoneDelay-1];
  assign lanes_opbuf_lookup_valid_o = '0;
  assign lanes_opbuf_lookup_o = '0;
  assign lanes_opbuf_rd_valid_o = '0;
  assign lanes_opbuf_rd_o = '0;
  assign lanes_opbuf_rd_key_o = '0;
  assign lanes_opbuf_wr_valid_o = '0;
  assign lanes_opbuf_wr_o = '0;
  assign lanes_opbuf_result_ready_valid_o = 1'b0;
  assign lanes_opbuf_result_ready_o = '0;
  assign lanes_seq_flags_valid_o = 1'b0;
  assign lanes_seq_flags_cmd_o = '0;
  assign lanes_seq_flags_o = '0;
  assign lanes_regs_active_o = 1'b0;
  assign lanes_regs_operand_wait_o = 1'b0;

endmodule
