module mpim_seq_accept
  import mpim_pkg::*;
#(
    parameter bit FpEnable = 1'b1,
    localparam int unsigned NumOperands = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        push_valid_i,
    input descriptor_t push_desc_i,

    input region_t [NumRegions-1:0] regions_i,
    input logic    [    NumCtx-1:0] ctx_enable_i,
    input logic                     cancel_mode_i,

    output logic                     checking_o,
    output logic                     accept_valid_o,
    output cmd_info_t                accept_info_o,
    output logic        [SwTagW-1:0] accept_sw_tag_o,
    output status_e                  accept_status_o,
    output operand_e                 accept_fault_operand_o,
    output sector_idx_t              accept_fault_sector_o,

    // operand ranges for the overlap check, last sector inclusive
    output logic [NumOperands-1:0][SectorAddrW:0] accept_end_o,
    output logic [NumOperands-1:0]                accept_check_o
);

  localparam int unsigned ReduceWidth = 8;
  localparam int unsigned ReduceFirst = NumRegions / ReduceWidth;

  typedef logic [SectorAddrW:0] sector_end_t;
  typedef logic [SectorIdxW-1:0] offset_t;

  function automatic offset_t max_of_pair(offset_t left, offset_t right);
    return (left > right) ? left : right;
  endfunction

  function automatic offset_t max_of_eight(offset_t [ReduceWidth-1:0] values);
    offset_t [3:0] level1;
    offset_t [1:0] level2;
    for (int i = 0; i < 4; i++) begin
      level1[i] = max_of_pair(values[2*i], values[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level2[i] = max_of_pair(level1[2*i], level1[2*i+1]);
    end
    return max_of_pair(level2[0], level2[1]);
  endfunction

  // fields common to every stage
  typedef struct packed {
    cmd_info_t info;
    logic [SwTagW-1:0] sw_tag;
    logic invalid;
    logic unsupported;
    logic [NumOperands-1:0] check;
    logic [NumOperands-1:0][SectorAddrW:0] ends;
  } stage_t;

  // descriptor stage
  logic s0_valid_q;
  opcode_e s0_opcode_q;
  etype_e s0_etype_q;
  cond_e s0_cond_q;
  logic s0_b_scalar_q;
  ctx_t s0_ctx_q;
  logic [SwTagW-1:0] s0_sw_tag_q;
  logic [31:0] s0_length_q;
  logic [NumOperands-1:0][63:0] s0_addr_q;
  logic [63:0] s0_scalar_q;
  logic [SectorCntW-1:0] s0_sectors_m1_q;

  logic [SectorCntW-1:0] push_sectors;
  logic [SectorCntW-1:0] push_sectors_m1;

  /* verilator lint_off UNUSEDSIGNAL */
  // reserved descriptor fields are ignored
  descriptor_t push_desc_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign push_desc_unused = push_desc_i;

  assign push_sectors = SectorCntW'(push_desc_i.length[LenW-1:SectorOffW]);
  assign push_sectors_m1 = (push_desc_i.length[SectorOffW-1:0] == '0) ? push_sectors - 1'b1
                                                                      : push_sectors;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      s0_opcode_q <= push_desc_i.opcode;
      s0_etype_q <= push_desc_i.etype;
      s0_cond_q <= push_desc_i.cond;
      s0_b_scalar_q <= push_desc_i.b_scalar;
      s0_ctx_q <= push_desc_i.ctx;
      s0_sw_tag_q <= push_desc_i.sw_tag;
      s0_length_q <= push_desc_i.length;
      s0_addr_q[OperandA] <= push_desc_i.src_a_addr;
      s0_addr_q[OperandB] <= push_desc_i.src_b_addr;
      s0_addr_q[OperandD] <= push_desc_i.dst_addr;
      s0_scalar_q <= push_desc_i.scalar;
      s0_sectors_m1_q <= push_sectors_m1;
    end
  end

  // validation
  logic s0_op_known;
  logic s0_op_fp;
  logic s0_op_int;
  logic s0_type_ok;
  logic s0_cond_ok;
  logic s0_mode_ok;
  logic s0_length_ok;
  logic s0_align_ok;
  logic s0_len_zero;
  logic [NumOperands-1:0] s0_used;
  len_t s0_len;
  logic [SectorCntW-1:0] s0_num_sectors;
  logic [SectorOffW:0] s0_last_bytes;
  logic [NumOperands-1:0][SectorAddrW-1:0] s0_start;
  sector_end_t [NumOperands-1:0] s0_end;
  stage_t s0_stage;

  assign s0_op_fp = op_is_fp(s0_opcode_q);
  assign s0_op_int = op_is_int(s0_opcode_q);
  assign s0_op_known = s0_op_fp || s0_op_int || (s0_opcode_q inside {OpCopy, OpFill});

  always_comb begin
    if (s0_op_fp) begin
      s0_type_ok = s0_etype_q inside {TypeF32, TypeF64};
    end else if (s0_op_int) begin
      s0_type_ok = s0_etype_q inside {TypeI32, TypeU32, TypeI64, TypeU64};
    end else begin
      s0_type_ok = s0_etype_q inside {TypeI32, TypeU32, TypeI64, TypeU64, TypeF32, TypeF64};
    end
  end

  assign s0_cond_ok = (s0_opcode_q != OpCmpSel) || (s0_cond_q <= CondGe);
  assign s0_mode_ok = !(s0_b_scalar_q && (s0_opcode_q inside {OpCopy, OpFill, OpCmpSel, OpFma}));
  assign s0_length_ok = (s0_length_q <= 32'(MaxLenBytes))
                     && (s0_length_q[1:0] == '0)
                     && (!type_is_wide(
      s0_etype_q
  ) || !s0_length_q[2]);

  assign s0_used[OperandA] = op_reads_a(s0_opcode_q);
  assign s0_used[OperandB] = op_reads_b_vector(s0_opcode_q, s0_b_scalar_q);
  assign s0_used[OperandD] = 1'b1;

  always_comb begin
    s0_align_ok = 1'b1;
    for (int op = 0; op < NumOperands; op++) begin
      if (s0_used[op] && ((s0_addr_q[op][SectorOffW-1:0] != '0)
                          || (s0_addr_q[op][63:AddrW] != '0))) begin
        s0_align_ok = 1'b0;
      end
    end
  end

  // sector counts and ranges
  assign s0_len = s0_length_q[LenW-1:0];
  assign s0_len_zero = (s0_len == '0);
  assign s0_num_sectors = s0_len_zero ? '0 : s0_sectors_m1_q + 1'b1;
  assign s0_last_bytes = s0_len_zero ? '0
                       : (s0_len[SectorOffW-1:0] == '0) ? (SectorOffW + 1)'(SectorBytes)
                       : {1'b0, s0_len[SectorOffW-1:0]};

  always_comb begin
    for (int op = 0; op < NumOperands; op++) begin
      s0_start[op] = s0_addr_q[op][AddrW-1:SectorOffW];
      s0_end[op]   = {1'b0, s0_start[op]} + sector_end_t'(s0_sectors_m1_q);
    end
  end

  always_comb begin
    s0_stage = '0;
    s0_stage.info.run = 1'b1;
    s0_stage.info.opcode = s0_opcode_q;
    s0_stage.info.etype = s0_etype_q;
    s0_stage.info.cond = s0_cond_q;
    s0_stage.info.b_scalar = s0_b_scalar_q;
    s0_stage.info.ctx = s0_ctx_q;
    s0_stage.info.len = s0_len;
    s0_stage.info.num_sectors = s0_num_sectors;
    s0_stage.info.last_bytes = s0_last_bytes;
    s0_stage.info.src_a = s0_start[OperandA];
    s0_stage.info.src_b = s0_start[OperandB];
    s0_stage.info.dst = s0_start[OperandD];
    s0_stage.info.scalar = s0_scalar_q;
    s0_stage.sw_tag = s0_sw_tag_q;
    s0_stage.invalid = !(s0_op_known && s0_type_ok && s0_cond_ok && s0_mode_ok
                         && s0_length_ok && s0_align_ok);
    s0_stage.unsupported = s0_op_fp && !FpEnable;
    s0_stage.check = s0_len_zero ? '0 : s0_used;
    s0_stage.ends = s0_end;
  end

  // decoded stage
  logic s1_valid_q;
  stage_t s1_stage_q;
  logic [NumOperands-1:0][SectorAddrW-1:0] s1_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_stage_q <= s0_stage;
      s1_start_q <= s0_start;
    end
  end

  // region compares, one per region and operand
  logic [NumOperands-1:0][NumRegions-1:0] s1_whole;
  offset_t [NumOperands-1:0][NumRegions-1:0] s1_reach;

  always_comb begin
    for (int op = 0; op < NumOperands; op++) begin
      for (int region = 0; region < NumRegions; region++) begin
        logic grant;
        logic holds_start;
        logic holds_end;
        grant = regions_i[region].valid
             && ((op == int'(OperandD)) ? regions_i[region].write : regions_i[region].read)
             && regions_i[region].ctx_mask[s1_stage_q.info.ctx];
        holds_start = grant
                   && (s1_start_q[op] >= regions_i[region].base)
                   && (s1_start_q[op] <= regions_i[region].limit);
        holds_end = (s1_stage_q.ends[op] <= {1'b0, regions_i[region].limit});
        s1_whole[op][region] = holds_start && holds_end;
        // a region that holds the start but not the end ends inside the operand, so the
        // distance to the sector after its limit fits in a sector index
        s1_reach[op][region] = (holds_start && !holds_end)
                             ? offset_t'(regions_i[region].limit[SectorIdxW-1:0]
                                         - s1_start_q[op][SectorIdxW-1:0] + 1'b1)
                             : '0;
      end
    end
  end

  // compared stage
  logic s2_valid_q;
  stage_t s2_stage_q;
  logic [NumOperands-1:0][NumRegions-1:0] s2_whole_q;
  offset_t [NumOperands-1:0][NumRegions-1:0] s2_reach_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_stage_q <= s1_stage_q;
      s2_whole_q <= s1_whole;
      s2_reach_q <= s1_reach;
    end
  end

  // first reduction, regions in groups of eight
  logic [NumOperands-1:0] s2_any_whole;
  offset_t [NumOperands-1:0][ReduceWidth-1:0] s2_reach_max;

  always_comb begin
    for (int op = 0; op < NumOperands; op++) begin
      s2_any_whole[op] = |s2_whole_q[op];
      for (int group = 0; group < ReduceWidth; group++) begin
        s2_reach_max[op][group] = max_of_eight(s2_reach_q[op][group*ReduceFirst+:ReduceFirst]);
      end
    end
  end

  // reduced stage
  logic s3_valid_q;
  stage_t s3_stage_q;
  logic [NumOperands-1:0] s3_any_whole_q;
  offset_t [NumOperands-1:0][ReduceWidth-1:0] s3_reach_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_stage_q <= s2_stage_q;
      s3_any_whole_q <= s2_any_whole;
      s3_reach_max_q <= s2_reach_max;
    end
  end

  // final reduction and status
  offset_t [NumOperands-1:0] s3_first_bad;
  logic [NumOperands-1:0] s3_region_fail;
  logic s3_region_fault;
  operand_e s3_fault_operand;
  sector_idx_t s3_fault_sector;

  always_comb begin
    for (int op = 0; op < NumOperands; op++) begin
      s3_first_bad[op]   = max_of_eight(s3_reach_max_q[op]);
      s3_region_fail[op] = s3_stage_q.check[op] && !s3_any_whole_q[op];
    end
  end

  always_comb begin
    s3_region_fault  = 1'b1;
    s3_fault_operand = OperandNone;
    s3_fault_sector  = '0;
    if (s3_region_fail[OperandA]) begin
      s3_fault_operand = OperandA;
      s3_fault_sector  = s3_first_bad[OperandA];
    end else if (s3_region_fail[OperandB]) begin
      s3_fault_operand = OperandB;
      s3_fault_sector  = s3_first_bad[OperandB];
    end else if (s3_region_fail[OperandD]) begin
      s3_fault_operand = OperandD;
      s3_fault_sector  = s3_first_bad[OperandD];
    end else begin
      s3_region_fault = 1'b0;
    end
  end

  always_comb begin
    accept_status_o = StatusOk;
    accept_fault_operand_o = OperandNone;
    accept_fault_sector_o = '0;
    if (cancel_mode_i) begin
      accept_status_o = StatusCancelled;
    end else if (!ctx_enable_i[s3_stage_q.info.ctx]) begin
      accept_status_o = StatusContextDisabled;
    end else if (s3_stage_q.invalid) begin
      accept_status_o = StatusInvalid;
    end else if (s3_stage_q.unsupported) begin
      accept_status_o = StatusUnsupported;
    end else if (s3_region_fault) begin
      accept_status_o = StatusRegionFault;
      accept_fault_operand_o = s3_fault_operand;
      accept_fault_sector_o = s3_fault_sector;
    end
  end

  always_comb begin
    accept_info_o = s3_stage_q.info;
    accept_info_o.run = (accept_status_o == StatusOk);
  end

  assign checking_o = s0_valid_q || s1_valid_q || s2_valid_q;
  assign accept_valid_o = s3_valid_q;
  assign accept_sw_tag_o = s3_stage_q.sw_tag;
  assign accept_end_o    = s3_stage_q.ends;
  assign accept_check_o  = s3_stage_q.check;

endmodule
