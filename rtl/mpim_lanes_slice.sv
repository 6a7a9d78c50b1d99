module mpim_lanes_slice
  import mpim_pkg::*;
#(
  parameter int unsigned Slice = 0,
  parameter bit FpEnable = 1'b1,
  parameter int unsigned OpQueueDepth = 16,
  parameter int unsigned ReadAheadDepth = 5,
  parameter int unsigned LaneLatency = 10,
  parameter int unsigned ResultDepth = 12
) (
  input logic clk_i,
  input logic rst_ni,

  // sector from the skew chain
  input logic                     skew_slice_valid_i,
  input opcode_e                  skew_slice_opcode_i,
  input etype_e                   skew_slice_etype_i,
  input cond_e                    skew_slice_cond_i,
  input logic                     skew_slice_b_vector_i,
  input logic      [        63:0] skew_slice_scalar_i,
  input slot_ref_t                skew_slice_a_ref_i,
  input slot_ref_t                skew_slice_b_ref_i,
  input logic      [SectorOffW:0] skew_slice_bytes_i,

  // dispatcher credit
  output logic slice_dispatch_pop_o,

  // b read permission, used by the slice that releases b
  input logic release_slice_b_enable_i,

  // operand reads
  output logic       slice_opbuf_a_rd_valid_o,
  output buf_rreq_t  slice_opbuf_a_rd_o,
  input  logic       opbuf_slice_a_rd_ready_i,
  input  logic       opbuf_slice_a_data_valid_i,
  input  beat_data_t opbuf_slice_a_data_i,
  output logic       slice_opbuf_b_rd_valid_o,
  output buf_rreq_t  slice_opbuf_b_rd_o,
  input  logic       opbuf_slice_b_rd_ready_i,
  input  logic       opbuf_slice_b_data_valid_i,
  input  beat_data_t opbuf_slice_b_data_i,

  // result writes
  output logic      slice_opbuf_wr_valid_o,
  output buf_wreq_t slice_opbuf_wr_o,
  output fp_flags_t slice_opbuf_wr_flags_o,
  input  logic      opbuf_slice_wr_ready_i,

  output logic slice_regs_active_o
);

  localparam int unsigned OpCntW = $clog2(OpQueueDepth + 1);
  localparam int unsigned ReadAheadCntW = $clog2(ReadAheadDepth + 1);
  localparam int unsigned ResultCntW = $clog2(ResultDepth + 1);
  localparam int unsigned AluLatency = 2;
  localparam int unsigned AluFirst = 2;
  localparam int unsigned AluLast = AluFirst + AluLatency - 1;
  localparam logic IsReleaseSlice = (Slice == NumLaneSlices - 1);
  localparam int unsigned BeatBytes = VaultDataW / 8;
  localparam int unsigned NumPairs = VaultDataW / 64;
  localparam int unsigned NumElements = VaultDataW / 32;

  typedef struct packed {
    opcode_e     opcode;
    etype_e      etype;
    cond_e       cond;
    logic        b_vector;
    logic [63:0] scalar;
    slot_ref_t   a_ref;
  } slice_op_t;

  typedef struct packed {
    slot_ref_t  a_ref;
    beat_data_t data;
    fp_flags_t  flags;
  } slice_result_t;

  function automatic logic [63:0] widen_scalar(logic [63:0] scalar, etype_e etype);
    return type_is_wide(etype) ? scalar : {2{scalar[31:0]}};
  endfunction

  // space in every queue below is guaranteed by the dispatcher credit, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_request_push_ready;
  logic b_request_push_ready;
  logic op_push_ready;
  logic a_data_push_ready;
  logic b_data_push_ready;
  logic result_push_ready;
  logic [OpCntW-1:0] a_request_count;
  logic [OpCntW-1:0] b_request_count;
  logic [OpCntW-1:0] op_count;
  logic [ReadAheadCntW-1:0] a_data_count;
  logic [ReadAheadCntW-1:0] b_data_count;
  logic [ResultCntW-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // request and operation queues
  slice_op_t skew_op;
  logic a_request_valid;
  logic b_request_valid;
  // the result slot travels with the operation, the requests need the read slot alone
  /* verilator lint_off UNUSEDSIGNAL */
  slot_ref_t a_request;
  slot_ref_t b_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic op_valid;
  slice_op_t op;
  logic a_grant;
  logic b_grant;
  logic start;

  assign skew_op.opcode = skew_slice_opcode_i;
  assign skew_op.etype = skew_slice_etype_i;
  assign skew_op.cond = skew_slice_cond_i;
  assign skew_op.b_vector = skew_slice_b_vector_i;
  // the scalar enters the queue already repeated to 64 bits, so no type select sits between the
  // queue and the fma operand inputs
  assign skew_op.scalar = widen_scalar(skew_slice_scalar_i, skew_slice_etype_i);
  assign skew_op.a_ref = skew_slice_a_ref_i;

  mpim_fifo #(
    .data_t(slot_ref_t),
    .Depth (OpQueueDepth)
  ) u_a_request (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(skew_slice_valid_i),
    .push_data_i(skew_slice_a_ref_i),
    .push_ready_o(a_request_push_ready),
    .pop_valid_o(a_request_valid),
    .pop_data_o(a_request),
    .pop_ready_i(a_grant),
    .count_o(a_request_count)
  );

  mpim_fifo #(
    .data_t(slot_ref_t),
    .Depth (OpQueueDepth)
  ) u_b_request (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(skew_slice_valid_i && skew_slice_b_vector_i),
    .push_data_i(skew_slice_b_ref_i),
    .push_ready_o(b_request_push_ready),
    .pop_valid_o(b_request_valid),
    .pop_data_o(b_request),
    .pop_ready_i(b_grant),
    .count_o(b_request_count)
  );

  mpim_fifo #(
    .data_t(slice_op_t),
    .Depth (OpQueueDepth)
  ) u_op (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(skew_slice_valid_i),
    .push_data_i(skew_op),
    .push_ready_o(op_push_ready),
    .pop_valid_o(op_valid),
    .pop_data_o(op),
    .pop_ready_i(start),
    .count_o(op_count)
  );

  // operand reads, limited by the read-ahead space
  logic [ReadAheadCntW-1:0] a_outstanding_q;
  logic [ReadAheadCntW-1:0] b_outstanding_q;

  assign slice_opbuf_a_rd_valid_o = a_request_valid &&
      (a_outstanding_q != ReadAheadCntW'(ReadAheadDepth));
  assign slice_opbuf_a_rd_o.bank = a_request.bank;
  assign slice_opbuf_a_rd_o.slot = a_request.read_slot;
  assign slice_opbuf_a_rd_o.beat = beat_idx_t'(Slice);
  assign slice_opbuf_a_rd_o.release_use = 1'b0;

  assign slice_opbuf_b_rd_valid_o = b_request_valid && release_slice_b_enable_i &&
      (b_outstanding_q != ReadAheadCntW'(ReadAheadDepth));
  assign slice_opbuf_b_rd_o.bank = b_request.bank;
  assign slice_opbuf_b_rd_o.slot = b_request.read_slot;
  assign slice_opbuf_b_rd_o.beat = beat_idx_t'(Slice);
  assign slice_opbuf_b_rd_o.release_use = IsReleaseSlice;

  assign a_grant = slice_opbuf_a_rd_valid_o && opbuf_slice_a_rd_ready_i;
  assign b_grant = slice_opbuf_b_rd_valid_o && opbuf_slice_b_rd_ready_i;

  // read-ahead data
  logic a_data_valid;
  beat_data_t a_data;
  logic b_data_valid;
  beat_data_t b_data;
  logic b_pop;

  assign b_pop = start && op.b_vector;

  mpim_fifo #(
    .data_t(beat_data_t),
    .Depth (ReadAheadDepth)
  ) u_a_data (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(opbuf_slice_a_data_valid_i),
    .push_data_i(opbuf_slice_a_data_i),
    .push_ready_o(a_data_push_ready),
    .pop_valid_o(a_data_valid),
    .pop_data_o(a_data),
    .pop_ready_i(start),
    .count_o(a_data_count)
  );

  mpim_fifo #(
    .data_t(beat_data_t),
    .Depth (ReadAheadDepth)
  ) u_b_data (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(opbuf_slice_b_data_valid_i),
    .push_data_i(opbuf_slice_b_data_i),
    .push_ready_o(b_data_push_ready),
    .pop_valid_o(b_data_valid),
    .pop_data_o(b_data),
    .pop_ready_i(b_pop),
    .count_o(b_data_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_outstanding_q <= '0;
      b_outstanding_q <= '0;
    end else begin
      if (a_grant != start) begin
        a_outstanding_q <= a_grant ? a_outstanding_q + 1'b1 : a_outstanding_q - 1'b1;
      end
      if (b_grant != b_pop) begin
        b_outstanding_q <= b_grant ? b_outstanding_q + 1'b1 : b_outstanding_q - 1'b1;
      end
    end
  end

  // the operation pipeline never stalls, so a beat starts only with a result entry reserved
  logic result_valid;
  slice_result_t result;
  logic wr_grant;
  logic [ResultCntW-1:0] result_reserved_q;

  assign start = op_valid && a_data_valid && (!op.b_vector || b_data_valid) &&
      (result_reserved_q != ResultCntW'(ResultDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_reserved_q <= '0;
    end else if (start != wr_grant) begin
      result_reserved_q <= start ? result_reserved_q + 1'b1 : result_reserved_q - 1'b1;
    end
  end

  // stage 1: operands
  logic [LaneLatency:1] stage_valid_q;
  slot_ref_t [LaneLatency:1] stage_ref_q;
  opcode_e opcode_q;
  etype_e etype_q;
  cond_e cond_q;
  beat_data_t a_q;
  beat_data_t b_q;
  logic [63:0] scalar_q;
  beat_data_t scalar_beat;
  beat_data_t scalar_operand;
  beat_data_t b_operand;

  // scalar b, replicated at the element width
  assign scalar_operand = beat_data_t'({(VaultDataW / 64) {op.scalar}});
  assign b_operand = op.b_vector ? b_data : scalar_operand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LaneLatency-1:1], start};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      stage_ref_q[1] <= op.a_ref;
      opcode_q <= op.opcode;
      etype_q <= op.etype;
      cond_q <= op.cond;
      a_q <= a_data;
      b_q <= b_operand;
      scalar_q <= op.scalar;
    end
    for (int unsigned stage = 2; stage <= LaneLatency; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_ref_q[stage] <= stage_ref_q[stage-1];
      end
    end
  end

  assign scalar_beat = beat_data_t'({(VaultDataW / 64) {scalar_q}});

  // stages 2 and 3: integer alu
  beat_data_t alu_result;
  fp_flags_t  alu_flags;

  mpim_lanes_alu u_alu (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(stage_valid_q[1]),
    .opcode_i(opcode_q),
    .etype_i(etype_q),
    .cond_i(cond_q),
    .a_i(a_q),
    .b_i(b_q),
    .s_i(scalar_beat),
    .result_o(alu_result),
    .flags_o(alu_flags)
  );

  // remaining stages up to the common lane latency
  beat_data_t [LaneLatency:AluLast+1] delay_data_q;
  fp_flags_t  [LaneLatency:AluLast+1] delay_flags_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = AluLast + 1; stage <= LaneLatency; stage++) begin
      if (stage_valid_q[stage-1]) begin
        if (stage == AluLast + 1) begin
          delay_data_q[stage]  <= alu_result;
          delay_flags_q[stage] <= alu_flags;
        end else begin
          delay_data_q[stage]  <= delay_data_q[stage-1];
          delay_flags_q[stage] <= delay_flags_q[stage-1];
        end
      end
    end
  end

  // fp lanes, one fused multiply-add per 64-bit lane pair
  beat_data_t lane_data;
  fp_flags_t  lane_flags;

  if (FpEnable) begin : g_fp
    typedef logic [NumElements-1:0] active_t;

    active_t skew_active;
    active_t active;
    logic fp_start;
    // the pairs run in lockstep, so pair 0 stands for all of them and the checker compares them
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NumPairs-1:0] pair_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    beat_data_t fp_result;
    fp_flags_t [NumPairs-1:0] pair_flags;
    fp_flags_t fp_flags;

    // space is guaranteed by the dispatcher credit as for the operation queue
    /* verilator lint_off UNUSEDSIGNAL */
    logic active_push_ready;
    logic active_valid;
    logic [OpCntW-1:0] active_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // elements of this beat within the length
    always_comb begin
      for (int unsigned element = 0; element < NumElements; element++) begin
        skew_active[element] = ((SectorOffW + 1)'(Slice * BeatBytes + 4 * element) <
            skew_slice_bytes_i);
      end
    end

    mpim_fifo #(
      .data_t(active_t),
      .Depth (OpQueueDepth)
    ) u_active (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(skew_slice_valid_i),
      .push_data_i(skew_active),
      .push_ready_o(active_push_ready),
      .pop_valid_o(active_valid),
      .pop_data_o(active),
      .pop_ready_i(start),
      .count_o(active_count)
    );

    // the fma units take their operands from the queue outputs, one stage ahead of the integer
    // operand register, so that the integer lane latency lines up with the shortest fma latency
    assign fp_start = start && op_is_fp(op.opcode);

    for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
      mpim_lanes_fma #(
        .Latency(LaneLatency)
      ) u_fma (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(fp_start),
        .wide_i(type_is_wide(op.etype)),
        .opcode_i(op.opcode),
        .a_i(a_data[pair*64+:64]),
        .b_i(b_operand[pair*64+:64]),
        .s_i(scalar_operand[63:0]),
        .active_i(active[2*pair+:2]),
        .valid_o(pair_valid[pair]),
        .result_o(fp_result[pair*64+:64]),
        .flags_o(pair_flags[pair])
      );
    end

    always_comb begin
      fp_flags = '0;
      for (int unsigned pair = 0; pair < NumPairs; pair++) begin
        fp_flags = fp_flags | pair_flags[pair];
      end
    end

    assign lane_data  = pair_valid[0] ? fp_result : delay_data_q[LaneLatency];
    assign lane_flags = pair_valid[0] ? fp_flags : delay_flags_q[LaneLatency];
  end else begin : g_no_fp
    // the integer-and-move lanes drive a constant here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SectorOffW:0] unused_bytes;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_bytes = skew_slice_bytes_i;
    assign lane_data = delay_data_q[LaneLatency];
    assign lane_flags = delay_flags_q[LaneLatency];
  end

  // result queue and writes
  slice_result_t stage_result;

  assign stage_result.a_ref = stage_ref_q[LaneLatency];
  assign stage_result.data = lane_data;
  assign stage_result.flags = lane_flags;
  assign wr_grant = result_valid && opbuf_slice_wr_ready_i;

  mpim_fifo #(
    .data_t(slice_result_t),
    .Depth (ResultDepth)
  ) u_result (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_valid_i(stage_valid_q[LaneLatency]),
    .push_data_i(stage_result),
    .push_ready_o(result_push_ready),
    .pop_valid_o(result_valid),
    .pop_data_o(result),
    .pop_ready_i(wr_grant),
    .count_o(result_count)
  );

  assign slice_opbuf_wr_valid_o = result_valid;
  assign slice_opbuf_wr_o.bank = result.a_ref.bank;
  assign slice_opbuf_wr_o.slot = result.a_ref.slot;
  assign slice_opbuf_wr_o.beat = beat_idx_t'(Slice);
  assign slice_opbuf_wr_o.data = result.data;
  assign slice_opbuf_wr_flags_o = result.flags;

  assign slice_dispatch_pop_o = start;
  assign slice_regs_active_o = start;

endmodule
