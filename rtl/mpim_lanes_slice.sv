module mpim_lanes_slice
  import mpim_pkg::*;
#(
  parameter int unsigned Slice = 0,
  parameter bit FpEnable = 1'b1,
  parameter int unsigned LaneLatency = 10
) (
  input logic clk_i,
  input logic rst_ni,

  // sector at the read stage
  input logic      read_valid_i,
  input logic      read_ghost_i,
  input logic      read_b_late_i,
  input slot_ref_t read_a_ref_i,
  input slot_ref_t read_b_ref_i,
  input logic      read_b_vector_i,
  input logic      read_shared_i,
  input cmd_idx_t  read_cmd_i,
  input round_t    read_round_i,

  // the same sector LaneReadLatency cycles later, with its operand beats
  input logic                     start_valid_i,
  input logic                     start_b_capture_i,
  input logic                     start_b_late_i,
  input opcode_e                  start_opcode_i,
  input etype_e                   start_etype_i,
  input cond_e                    start_cond_i,
  input logic                     start_b_vector_i,
  input logic                     start_shared_i,
  input logic      [        63:0] start_scalar_i,
  input slot_ref_t                start_a_ref_i,
  input logic      [SectorOffW:0] start_bytes_i,

  // operand reads
  output logic       slice_opbuf_a_rd_valid_o,
  output buf_rreq_t  slice_opbuf_a_rd_o,
  output lane_read_key_t slice_opbuf_a_rd_key_o,
  input  beat_data_t opbuf_slice_a_data_i,
  output logic       slice_opbuf_b_rd_valid_o,
  output buf_rreq_t  slice_opbuf_b_rd_o,
  output lane_read_key_t slice_opbuf_b_rd_key_o,
  input  beat_data_t opbuf_slice_b_data_i,

  // result writes
  output logic      slice_opbuf_wr_valid_o,
  output buf_wreq_t slice_opbuf_wr_o,
  output fp_flags_t slice_opbuf_wr_flags_o
);

  localparam int unsigned AluLatency = 2;
  localparam int unsigned AluFirst = 2;
  localparam int unsigned AluLast = AluFirst + AluLatency - 1;
  localparam logic IsReleaseSlice = (Slice == NumLaneSlices - 1);
  localparam int unsigned BeatBytes = VaultDataW / 8;
  localparam int unsigned NumPairs = VaultDataW / 64;
  localparam int unsigned NumElements = VaultDataW / 32;

  // Operand reads, the b read of the last beat ends the lanes' use of the b slot and names the
  // map entry that held it. The first entry of a split sector makes only the b reads, the
  // second only the a reads.
  assign slice_opbuf_a_rd_valid_o = read_valid_i && !read_ghost_i;
  assign slice_opbuf_a_rd_o.bank = read_a_ref_i.bank;
  assign slice_opbuf_a_rd_o.slot = read_a_ref_i.read_slot;
  assign slice_opbuf_a_rd_o.beat = beat_idx_t'(Slice);
  assign slice_opbuf_a_rd_o.release_use = IsReleaseSlice && read_b_vector_i && read_shared_i;
  assign slice_opbuf_a_rd_key_o = '{shift: 1'b0, cmd: read_cmd_i, round: read_round_i};

  assign slice_opbuf_b_rd_valid_o = read_valid_i && read_b_vector_i && !read_shared_i
                                 && !read_b_late_i;
  assign slice_opbuf_b_rd_o.bank = read_b_ref_i.bank;
  assign slice_opbuf_b_rd_o.slot = read_b_ref_i.read_slot;
  assign slice_opbuf_b_rd_o.beat = beat_idx_t'(Slice);
  assign slice_opbuf_b_rd_o.release_use = IsReleaseSlice;
  assign slice_opbuf_b_rd_key_o = '{shift: read_b_ref_i.read_shift, cmd: read_cmd_i,
                                    round: read_round_i};

  // the result slot travels with the operation
  /* verilator lint_off UNUSEDSIGNAL */
  slot_idx_t unused_read_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_read_slot = read_a_ref_i.slot ^ read_b_ref_i.slot ^ start_a_ref_i.read_slot
                          ^ slot_idx_t'(read_a_ref_i.read_shift)
                          ^ slot_idx_t'(start_a_ref_i.read_shift);

  // stage 1: operands
  logic start;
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
  beat_data_t b_data;
  beat_data_t b_operand;

  assign start = start_valid_i;

  // scalar b, replicated at the element width
  assign scalar_operand = beat_data_t'({(VaultDataW / 64) {start_scalar_i}});
  // b of a split sector arrived one cycle ahead of a
  beat_data_t b_late_q;

  always_ff @(posedge clk_i) begin
    if (start_b_capture_i) begin
      b_late_q <= opbuf_slice_b_data_i;
    end
  end

  assign b_data = start_shared_i ? opbuf_slice_a_data_i
                : start_b_late_i ? b_late_q : opbuf_slice_b_data_i;
  assign b_operand = start_b_vector_i ? b_data : scalar_operand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LaneLatency-1:1], start};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      stage_ref_q[1] <= start_a_ref_i;
      opcode_q <= start_opcode_i;
      etype_q <= start_etype_i;
      cond_q <= start_cond_i;
      a_q <= opbuf_slice_a_data_i;
      b_q <= b_operand;
      scalar_q <= start_scalar_i;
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
    logic [NumElements-1:0] active;
    logic fp_start;
    // the pairs run in lockstep, so pair 0 stands for all of them and the checker compares them
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NumPairs-1:0] pair_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    beat_data_t fp_result;
    fp_flags_t [NumPairs-1:0] pair_flags;
    fp_flags_t fp_flags;

    // elements of this beat within the length
    always_comb begin
      for (int unsigned element = 0; element < NumElements; element++) begin
        active[element] = ((SectorOffW + 1)'(Slice * BeatBytes + 4 * element) < start_bytes_i);
      end
    end

    // the fma units take their operands at the start stage, one stage ahead of the integer
    // operand register, so that the integer lane latency lines up with the shortest fma latency
    assign fp_start = start && op_is_fp(start_opcode_i);

    for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
      mpim_lanes_fma #(
        .Latency(LaneLatency)
      ) u_fma (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(fp_start),
        .wide_i(type_is_wide(start_etype_i)),
        .opcode_i(start_opcode_i),
        .a_i(opbuf_slice_a_data_i[pair*64+:64]),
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

    assign unused_bytes = start_bytes_i;
    assign lane_data = delay_data_q[LaneLatency];
    assign lane_flags = delay_flags_q[LaneLatency];
  end

  // result write, never refused
  assign slice_opbuf_wr_valid_o = stage_valid_q[LaneLatency];
  assign slice_opbuf_wr_o.bank = stage_ref_q[LaneLatency].bank;
  assign slice_opbuf_wr_o.slot = stage_ref_q[LaneLatency].slot;
  assign slice_opbuf_wr_o.beat = beat_idx_t'(Slice);
  assign slice_opbuf_wr_o.data = lane_data;
  assign slice_opbuf_wr_flags_o = lane_flags;

endmodule
