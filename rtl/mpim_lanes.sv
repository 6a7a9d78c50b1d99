module mpim_lanes
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter bit FpEnable = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  // command table
  input cmd_info_t [QueueDepth-1:0] seq_cmd_table_i,
  input cmd_ptr_t                   seq_head_ptr_i,
  input cmd_ptr_t                   seq_tail_ptr_i,

  // operand buffer
  output logic             [1:0] lanes_opbuf_lookup_valid_o,
  output slot_lookup_t     [1:0] lanes_opbuf_lookup_o,
  input  logic             [1:0] opbuf_lanes_lookup_ready_i,
  input  logic             [1:0] opbuf_lanes_lookup_rsp_valid_i,
  input  slot_lookup_rsp_t [1:0] opbuf_lanes_lookup_rsp_i,

  // reads and writes are placed without clashes and never refused
  output logic       [2*NumLaneSlices-1:0] lanes_opbuf_rd_valid_o,
  output buf_rreq_t  [2*NumLaneSlices-1:0] lanes_opbuf_rd_o,
  output lane_read_key_t [2*NumLaneSlices-1:0] lanes_opbuf_rd_key_o,
  input  logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_valid_i,
  input  beat_data_t [2*NumLaneSlices-1:0] opbuf_lanes_rd_data_i,

  output logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_o,
  output buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_o,

  output logic      lanes_opbuf_result_ready_valid_o,
  output slot_ref_t lanes_opbuf_result_ready_o,

  // sticky flags per command
  output logic      lanes_seq_flags_valid_o,
  output cmd_idx_t  lanes_seq_flags_cmd_o,
  output fp_flags_t lanes_seq_flags_o,

  // activity for the counters
  output logic lanes_regs_active_o,
  output logic lanes_regs_operand_wait_o,

  // every entry before this pointer has left the lanes
  output cmd_ptr_t lanes_seq_done_ptr_o
);

  localparam int unsigned LaneLatency = 10;
  localparam int unsigned WriteDistance = LaneReadLatency + LaneLatency;
  localparam int unsigned SkewDepth = NumLaneSlices + LaneReadLatency;
  localparam int unsigned LastSlice = NumLaneSlices - 1;
  // a sector leaves two cycles after its last write request, when that write reaches the ram
  localparam int unsigned DoneStages = 2;
  localparam int unsigned FoundDepth = 8;
  localparam int unsigned CompleteDepth = 32;

  localparam int unsigned PtrW = $clog2(QueueDepth) + 1;
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned DoneDelay = LookupLatency;

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    slot_ref_t a_ref;
    cmd_ptr_t  ptr;
    cmd_idx_t  cmd;
    logic      first;
    logic      last;
  } complete_t;

  // lookup walks of a and b
  logic dispatch_lookup_flush;
  cmd_ptr_t dispatch_lookup_flush_ptr;
  logic [1:0] lookup_dispatch_valid;
  // walk positions of the lookup results are compared by the checker, and the sector of a gives
  // the round of the map key that a release names
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_ptr_t [1:0] lookup_dispatch_ptr;
  sector_idx_t [1:0] lookup_dispatch_sector;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_ref_t [1:0] lookup_dispatch_ref;
  logic [1:0] dispatch_lookup_pop;
  logic [1:0] lookup_req_valid;
  cmd_ptr_t [1:0] lookup_req_ptr;

  for (genvar operand = 0; operand < 2; operand++) begin : g_lookup
    mpim_lanes_lookup #(
      .NumPorts(NumPorts),
      .QueueDepth(QueueDepth),
      .FpEnable(FpEnable),
      .Operand((operand == 0) ? OperandA : OperandB),
      .FoundDepth(FoundDepth)
    ) u_lookup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .seq_cmd_table_i(seq_cmd_table_i),
      .seq_tail_ptr_i(seq_tail_ptr_i),
      .dispatch_lookup_flush_i(dispatch_lookup_flush),
      .dispatch_lookup_flush_ptr_i(dispatch_lookup_flush_ptr),
      .lookup_opbuf_valid_o(lanes_opbuf_lookup_valid_o[operand]),
      .lookup_opbuf_req_o(lanes_opbuf_lookup_o[operand]),
      .opbuf_lookup_ready_i(opbuf_lanes_lookup_ready_i[operand]),
      .opbuf_lookup_rsp_valid_i(opbuf_lanes_lookup_rsp_valid_i[operand]),
      .opbuf_lookup_rsp_i(opbuf_lanes_lookup_rsp_i[operand]),
      .lookup_dispatch_valid_o(lookup_dispatch_valid[operand]),
      .lookup_dispatch_ptr_o(lookup_dispatch_ptr[operand]),
      .lookup_dispatch_sector_o(lookup_dispatch_sector[operand]),
      .lookup_dispatch_ref_o(lookup_dispatch_ref[operand]),
      .dispatch_lookup_pop_i(dispatch_lookup_pop[operand]),
      .lookup_req_valid_o(lookup_req_valid[operand]),
      .lookup_req_ptr_o(lookup_req_ptr[operand])
    );
  end

  // dispatcher
  logic complete_pop;
  logic dispatch_valid;
  opcode_e dispatch_opcode;
  etype_e dispatch_etype;
  cond_e dispatch_cond;
  logic dispatch_b_vector;
  logic dispatch_shared;
  logic dispatch_ghost;
  logic dispatch_b_late;
  logic [63:0] dispatch_scalar;
  slot_ref_t dispatch_a_ref;
  slot_ref_t dispatch_b_ref;
  cmd_idx_t dispatch_cmd;
  cmd_ptr_t dispatch_ptr;
  cmd_ptr_t dispatch_walk_ptr;
  logic dispatch_first;
  logic dispatch_last;
  logic [SectorOffW:0] dispatch_bytes;

  mpim_lanes_dispatch #(
    .QueueDepth(QueueDepth),
    .FpEnable(FpEnable),
    .WriteDistance(WriteDistance)
  ) u_dispatch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .seq_cmd_table_i(seq_cmd_table_i),
    .seq_tail_ptr_i(seq_tail_ptr_i),
    .lookup_a_dispatch_valid_i(lookup_dispatch_valid[0]),
    .lookup_a_dispatch_ref_i(lookup_dispatch_ref[0]),
    .dispatch_lookup_a_pop_o(dispatch_lookup_pop[0]),
    .lookup_b_dispatch_valid_i(lookup_dispatch_valid[1]),
    .lookup_b_dispatch_ref_i(lookup_dispatch_ref[1]),
    .dispatch_lookup_b_pop_o(dispatch_lookup_pop[1]),
    .dispatch_lookup_flush_o(dispatch_lookup_flush),
    .dispatch_lookup_flush_ptr_o(dispatch_lookup_flush_ptr),
    .dispatch_slice_valid_o(dispatch_valid),
    .dispatch_slice_opcode_o(dispatch_opcode),
    .dispatch_slice_etype_o(dispatch_etype),
    .dispatch_slice_cond_o(dispatch_cond),
    .dispatch_slice_b_vector_o(dispatch_b_vector),
    .dispatch_slice_shared_o(dispatch_shared),
    .dispatch_slice_ghost_o(dispatch_ghost),
    .dispatch_slice_b_late_o(dispatch_b_late),
    .dispatch_slice_scalar_o(dispatch_scalar),
    .dispatch_slice_a_ref_o(dispatch_a_ref),
    .dispatch_slice_b_ref_o(dispatch_b_ref),
    .dispatch_slice_cmd_o(dispatch_cmd),
    .dispatch_slice_ptr_o(dispatch_ptr),
    .dispatch_slice_first_o(dispatch_first),
    .dispatch_slice_last_o(dispatch_last),
    .dispatch_slice_bytes_o(dispatch_bytes),
    .dispatch_regs_operand_wait_o(lanes_regs_operand_wait_o),
    .dispatch_walk_ptr_o(dispatch_walk_ptr)
  );

  // Skew chain. Slice k reads its beats of a sector at position k and
  // starts on them at position k + LaneReadLatency, when the data arrives.
  logic [SkewDepth-1:0] skew_valid_q;
  opcode_e [SkewDepth-1:0] skew_opcode_q;
  etype_e [SkewDepth-1:0] skew_etype_q;
  cond_e [SkewDepth-1:0] skew_cond_q;
  logic [SkewDepth-1:0] skew_b_vector_q;
  logic [SkewDepth-1:0] skew_shared_q;
  logic [SkewDepth-1:0] skew_ghost_q;
  logic [SkewDepth-1:0] skew_b_late_q;
  logic [SkewDepth-1:0][63:0] skew_scalar_q;
  slot_ref_t [SkewDepth-1:0] skew_a_ref_q;
  slot_ref_t [SkewDepth-1:0] skew_b_ref_q;
  cmd_idx_t [NumLaneSlices-1:0] skew_cmd_q;
  round_t [NumLaneSlices-1:0] skew_round_q;
  round_t dispatch_round_q;

  always_ff @(posedge clk_i) begin
    if (dispatch_lookup_pop[0]) begin
      dispatch_round_q <= round_t'(lookup_dispatch_sector[0] >> PortW);
    end
  end

  // the scalar enters the chain already repeated to 64 bits, so no type select sits between the
  // chain and the fma operand inputs
  always_comb begin
    skew_valid_q[0] = dispatch_valid;
    skew_opcode_q[0] = dispatch_opcode;
    skew_etype_q[0] = dispatch_etype;
    skew_cond_q[0] = dispatch_cond;
    skew_b_vector_q[0] = dispatch_b_vector;
    skew_shared_q[0] = dispatch_shared;
    skew_ghost_q[0] = dispatch_ghost;
    skew_b_late_q[0] = dispatch_b_late;
    skew_scalar_q[0] = type_is_wide(dispatch_etype) ? dispatch_scalar : {2{dispatch_scalar[31:0]}};
    skew_a_ref_q[0] = dispatch_a_ref;
    skew_b_ref_q[0] = dispatch_b_ref;
    skew_cmd_q[0] = dispatch_cmd;
    skew_round_q[0] = dispatch_round_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_valid_q[SkewDepth-1:1] <= '0;
    end else begin
      skew_valid_q[SkewDepth-1:1] <= skew_valid_q[SkewDepth-2:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 1; stage < SkewDepth; stage++) begin
      if (skew_valid_q[stage-1]) begin
        skew_opcode_q[stage] <= skew_opcode_q[stage-1];
        skew_etype_q[stage] <= skew_etype_q[stage-1];
        skew_cond_q[stage] <= skew_cond_q[stage-1];
        skew_b_vector_q[stage] <= skew_b_vector_q[stage-1];
        skew_shared_q[stage] <= skew_shared_q[stage-1];
        skew_ghost_q[stage] <= skew_ghost_q[stage-1];
        skew_b_late_q[stage] <= skew_b_late_q[stage-1];
        skew_scalar_q[stage] <= skew_scalar_q[stage-1];
        skew_a_ref_q[stage] <= skew_a_ref_q[stage-1];
        skew_b_ref_q[stage] <= skew_b_ref_q[stage-1];
      end
    end
    for (int unsigned stage = 1; stage < NumLaneSlices; stage++) begin
      if (skew_valid_q[stage-1]) begin
        skew_cmd_q[stage] <= skew_cmd_q[stage-1];
        skew_round_q[stage] <= skew_round_q[stage-1];
      end
    end
  end

  // sector bytes within the length, used by the fp lanes only
  logic [SkewDepth-1:0][SectorOffW:0] skew_bytes_q;

  if (FpEnable) begin : g_skew_bytes
    always_comb begin
      skew_bytes_q[0] = dispatch_bytes;
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned stage = 1; stage < SkewDepth; stage++) begin
        if (skew_valid_q[stage-1]) begin
          skew_bytes_q[stage] <= skew_bytes_q[stage-1];
        end
      end
    end
  end else begin : g_no_skew_bytes
    // the integer-and-move dispatcher drives a constant here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SectorOffW:0] unused_bytes;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_bytes = dispatch_bytes;
    assign skew_bytes_q = '0;
  end

  // slices
  fp_flags_t [NumLaneSlices-1:0] wr_flags;

  for (genvar slice = 0; slice < NumLaneSlices; slice++) begin : g_slice
    localparam int unsigned Start = slice + LaneReadLatency;

    mpim_lanes_slice #(
      .Slice(slice),
      .FpEnable(FpEnable),
      .LaneLatency(LaneLatency)
    ) u_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_valid_i(skew_valid_q[slice]),
      .read_ghost_i(skew_ghost_q[slice]),
      .read_b_late_i(skew_b_late_q[slice]),
      .read_a_ref_i(skew_a_ref_q[slice]),
      .read_b_ref_i(skew_b_ref_q[slice]),
      .read_b_vector_i(skew_b_vector_q[slice]),
      .read_shared_i(skew_shared_q[slice]),
      .read_cmd_i(skew_cmd_q[slice]),
      .read_round_i(skew_round_q[slice]),
      .start_valid_i(skew_valid_q[Start] && !skew_ghost_q[Start]),
      .start_b_capture_i(skew_valid_q[Start] && skew_ghost_q[Start]),
      .start_b_late_i(skew_b_late_q[Start]),
      .start_opcode_i(skew_opcode_q[Start]),
      .start_etype_i(skew_etype_q[Start]),
      .start_cond_i(skew_cond_q[Start]),
      .start_b_vector_i(skew_b_vector_q[Start]),
      .start_shared_i(skew_shared_q[Start]),
      .start_scalar_i(skew_scalar_q[Start]),
      .start_a_ref_i(skew_a_ref_q[Start]),
      .start_bytes_i(skew_bytes_q[Start]),
      .slice_opbuf_a_rd_valid_o(lanes_opbuf_rd_valid_o[slice]),
      .slice_opbuf_a_rd_o(lanes_opbuf_rd_o[slice]),
      .slice_opbuf_a_rd_key_o(lanes_opbuf_rd_key_o[slice]),
      .opbuf_slice_a_data_i(opbuf_lanes_rd_data_i[slice]),
      .slice_opbuf_b_rd_valid_o(lanes_opbuf_rd_valid_o[NumLaneSlices+slice]),
      .slice_opbuf_b_rd_o(lanes_opbuf_rd_o[NumLaneSlices+slice]),
      .slice_opbuf_b_rd_key_o(lanes_opbuf_rd_key_o[NumLaneSlices+slice]),
      .opbuf_slice_b_data_i(opbuf_lanes_rd_data_i[NumLaneSlices+slice]),
      .slice_opbuf_wr_valid_o(lanes_opbuf_wr_valid_o[slice]),
      .slice_opbuf_wr_o(lanes_opbuf_wr_o[slice]),
      .slice_opbuf_wr_flags_o(wr_flags[slice])
    );
  end

  // data valids only confirm the fixed read latency, the checker compares them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*NumLaneSlices-1:0] unused_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rd_valid = opbuf_lanes_rd_valid_i;

  // sticky flags of a sector, gathered along the slices as their writes pass
  fp_flags_t [NumLaneSlices-1:0] gather_flags_q;
  logic [DoneStages:1] done_valid_q;
  fp_flags_t done_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
    end else begin
      done_valid_q <= {done_valid_q[DoneStages-1:1], lanes_opbuf_wr_valid_o[LastSlice]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < NumLaneSlices; slice++) begin
      if (lanes_opbuf_wr_valid_o[slice]) begin
        gather_flags_q[slice] <= ((slice == 0) ? '0 : gather_flags_q[slice-1]) | wr_flags[slice];
      end
    end
    if (done_valid_q[1]) begin
      done_flags_q <= gather_flags_q[LastSlice];
    end
  end

  // completion, in dispatch order
  complete_t dispatch_complete;
  logic complete_valid;
  complete_t complete_head;
  fp_flags_t sector_flags;

  // a sector leaves a fixed time after it enters, so the queue never fills, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic complete_push_ready;
  logic [$clog2(CompleteDepth+1)-1:0] complete_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dispatch_complete.a_ref = dispatch_a_ref;
  assign dispatch_complete.ptr   = dispatch_ptr;
  assign dispatch_complete.cmd   = dispatch_cmd;
  assign dispatch_complete.first = dispatch_first;
  assign dispatch_complete.last  = dispatch_last;

  mpim_fifo #(
    .data_t(complete_t),
    .Depth (CompleteDepth)
  ) u_complete (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(dispatch_valid && !dispatch_ghost),
    .push_data_i(dispatch_complete),
    .push_ready_o(complete_push_ready),
    .pop_valid_o(complete_valid),
    .pop_data_o(complete_head),
    .pop_ready_i(complete_pop),
    .count_o(complete_count)
  );

  assign complete_pop = done_valid_q[DoneStages];
  assign sector_flags = done_flags_q;

  // result-ready, sticky flags and activity
  logic result_ready_valid_q;
  slot_ref_t result_ready_q;
  logic flags_valid_q;
  cmd_idx_t flags_cmd_q;
  fp_flags_t flags_q;
  fp_flags_t flags_sticky_q;
  fp_flags_t flags_command;
  logic active_q;

  assign flags_command = (complete_head.first ? '0 : flags_sticky_q) | sector_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_ready_valid_q <= 1'b0;
      flags_valid_q <= 1'b0;
      active_q <= 1'b0;
    end else begin
      result_ready_valid_q <= complete_pop;
      flags_valid_q <= complete_pop && complete_head.last;
      active_q <= skew_valid_q[LaneReadLatency] && !skew_ghost_q[LaneReadLatency];
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete_pop) begin
      result_ready_q <= complete_head.a_ref;
      flags_sticky_q <= flags_command;
    end
    if (complete_pop && complete_head.last) begin
      flags_cmd_q <= complete_head.cmd;
      flags_q <= flags_command;
    end
  end

  assign lanes_opbuf_result_ready_valid_o = result_ready_valid_q;
  assign lanes_opbuf_result_ready_o = result_ready_q;
  assign lanes_seq_flags_valid_o = flags_valid_q;
  assign lanes_seq_flags_cmd_o = flags_cmd_q;
  assign lanes_seq_flags_o = flags_q;
  assign lanes_regs_active_o = active_q;

  // done pointer, the oldest of the sectors in the slices, the sector entering them, the
  // dispatcher and any lookup request still presented. A position behind the head counts as the
  // head. The pointer is delayed by the lookup latency so that the answer to a squashed lookup
  // has arrived before an entry is reported as passed. The head is taken one cycle late, which
  // keeps the sequencer's head update off this path and can only hold the pointer back.
  ptr_t head;
  ptr_t done_offset;
  cmd_ptr_t head_q;
  cmd_ptr_t [DoneDelay-1:0] done_ptr_q;

  function automatic ptr_t head_offset(cmd_ptr_t ptr, ptr_t from);
    ptr_t offset;
    offset = ptr_t'(ptr) - from;
    return (offset > ptr_t'(QueueDepth)) ? '0 : offset;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= seq_head_ptr_i;
    end
  end

  assign head = ptr_t'(head_q);

  always_comb begin
    if (complete_valid) begin
      done_offset = head_offset(complete_head.ptr, head);
    end else if (dispatch_valid) begin
      done_offset = head_offset(dispatch_ptr, head);
    end else begin
      done_offset = head_offset(dispatch_walk_ptr, head);
    end
    for (int operand = 0; operand < 2; operand++) begin
      if (lookup_req_valid[operand]
          && (head_offset(lookup_req_ptr[operand], head) < done_offset)) begin
        done_offset = head_offset(lookup_req_ptr[operand], head);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ptr_q <= '0;
    end else begin
      done_ptr_q[0] <= cmd_ptr_t'(head + done_offset);
      for (int stage = 1; stage < DoneDelay; stage++) begin
        done_ptr_q[stage] <= done_ptr_q[stage-1];
      end
    end
  end

  assign lanes_seq_done_ptr_o = done_ptr_q[DoneDelay-1];

endmodule
