module mpim_fma_path
  import mpim_pkg::*;
#(
    parameter int unsigned SigW = 53,
    parameter int unsigned ExpW = 11,
    parameter bit HasSingle = 1'b1,
    localparam int unsigned DataW = ExpW + SigW,
    localparam int unsigned ProductW = 2 * SigW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic                single_i,
    input opcode_e             opcode_i,
    input logic    [DataW-1:0] a_i,
    input logic    [DataW-1:0] b_i,
    input logic    [DataW-1:0] s_i,

    // multiplier operands before stage 1, product rows after stage 3
    output logic [    SigW-1:0] mul_a_o,
    output logic [    SigW-1:0] mul_c_o,
    input  logic [ProductW-1:0] product_sum_i,
    input  logic [ProductW-1:0] product_carry_i,

    output logic      [DataW-1:0] result_o,
    output fp_flags_t             flags_o
);

  localparam int unsigned NumStages = 5;
  localparam int unsigned FracW = SigW - 1;

  // binary32 carried in this path when HasSingle, significand in the top bits
  localparam int unsigned SingleExpW = 8;
  localparam int unsigned SingleFracW = 23;
  localparam int unsigned SingleFill = FracW - SingleFracW;

  // window from the top: carry, addend, two guard bits, product, three spare bits. the spare
  // bits keep round and sticky inside the window when a subnormal factor shortens the product
  localparam int unsigned WindowW = 3 * SigW + 6;
  localparam int unsigned ProductLsb = 3;
  localparam int unsigned AlignW = WindowW - 1;
  localparam int unsigned ShiftW = $clog2(WindowW + 1);
  localparam int unsigned ShiftMax = AlignW;
  localparam int unsigned IntExpW = ExpW + 3;

  localparam int unsigned ChunkW = 28;
  localparam int unsigned NumChunks = (WindowW + ChunkW - 1) / ChunkW;
  localparam int unsigned SumW = NumChunks * ChunkW;

  typedef logic signed [IntExpW-1:0] exp_t;
  typedef logic [WindowW-1:0] window_t;

  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;
  localparam int unsigned SingleBias = 127;

  // the product exponent is kept offset so that it equals the addend shift at eb = 0
  localparam exp_t ProductOffset = exp_t'(SigW + 3) - exp_t'(Bias);
  localparam exp_t SingleOffset = exp_t'(SigW + 3) - exp_t'(SingleBias);

  typedef struct packed {
    logic sign;
    logic [ExpW-1:0] exponent;
    logic [SigW-1:0] significand;
    logic zero;
    logic infinite;
    logic nan;
    logic signaling;
  } operand_t;

  function automatic operand_t unpack_native(logic [DataW-1:0] value);
    operand_t result;
    logic [ExpW-1:0] field;
    logic [FracW-1:0] fraction;
    logic subnormal;
    field = value[DataW-2-:ExpW];
    fraction = value[FracW-1:0];
    subnormal = (field == '0);
    result.sign = value[DataW-1];
    result.exponent = subnormal ? ExpW'(1) : field;
    result.significand = {!subnormal, fraction};
    result.zero = subnormal && (fraction == '0);
    result.infinite = (&field) && (fraction == '0);
    result.nan = (&field) && (fraction != '0);
    result.signaling = (&field) && !fraction[FracW-1] && (fraction != '0);
    return result;
  endfunction

  function automatic operand_t unpack_single(logic [31:0] value);
    operand_t result;
    logic [SingleExpW-1:0] field;
    logic [SingleFracW-1:0] fraction;
    logic subnormal;
    field = value[30-:SingleExpW];
    fraction = value[SingleFracW-1:0];
    subnormal = (field == '0);
    result.sign = value[31];
    result.exponent = subnormal ? ExpW'(1) : ExpW'(field);
    result.significand = SigW'({!subnormal, fraction}) << SingleFill;
    result.zero = subnormal && (fraction == '0);
    result.infinite = (&field) && (fraction == '0);
    result.nan = (&field) && (fraction != '0);
    result.signaling = (&field) && !fraction[SingleFracW-1] && (fraction != '0);
    return result;
  endfunction

  function automatic operand_t unpack(logic [DataW-1:0] value, logic single);
    if (HasSingle && single) begin
      return unpack_single(value[31:0]);
    end
    return unpack_native(value);
  endfunction

  // chunk sum for carry in 0 and 1 over one kogge-stone prefix tree
  typedef struct packed {
    logic carry_zero;
    logic [ChunkW-1:0] sum_zero;
    logic carry_one;
    logic [ChunkW-1:0] sum_one;
  } compound_t;

  function automatic compound_t compound_add(logic [ChunkW-1:0] x, logic [ChunkW-1:0] y);
    compound_t result;
    logic [ChunkW-1:0] propagate;
    logic [ChunkW-1:0] group_generate;
    logic [ChunkW-1:0] group_propagate;
    propagate = x ^ y;
    group_generate = x & y;
    group_propagate = propagate;
    for (int unsigned span = 1; span < ChunkW; span = span * 2) begin
      for (int unsigned position = ChunkW - 1; position >= span; position--) begin
        group_generate[position] = group_generate[position] ||
            (group_propagate[position] && group_generate[position-span]);
        group_propagate[position] = group_propagate[position] && group_propagate[position-span];
      end
    end
    result.sum_zero = propagate ^ {group_generate[ChunkW-2:0], 1'b0};
    result.sum_one = propagate ^ {group_generate[ChunkW-2:0] | group_propagate[ChunkW-2:0], 1'b1};
    result.carry_zero = group_generate[ChunkW-1];
    result.carry_one = group_generate[ChunkW-1] || group_propagate[ChunkW-1];
    return result;
  endfunction

  typedef struct packed {
    logic special;
    logic nan;
    logic sign;
    logic invalid;
  } special_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign_product;
    logic sign_addend;
    logic product_zero;
    exp_t exp_sum;
    exp_t exp_addend;
    exp_t exp_addend_offset;
    exp_t exp_addend_far;
    logic [SigW-1:0] sig_addend;
  } stage1_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign_product;
    logic sign_addend;
    logic subtract;
    exp_t limit;
    logic [ShiftW-1:0] shift;
    logic [SigW-1:0] sig_addend;
  } stage2_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign_product;
    logic sign_addend;
    logic subtract;
    exp_t limit;
    logic [AlignW-1:0] aligned;
    logic sticky;
  } stage3_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign_product;
    logic sign_addend;
    logic subtract;
    exp_t limit;
    logic sticky;
    logic [NumChunks-1:0][ChunkW-1:0] sum_zero;
    logic [NumChunks-1:0][ChunkW-1:0] sum_one;
    logic [NumChunks-1:0] carry_zero;
    logic [NumChunks-1:0] carry_one;
  } stage4_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign_product;
    logic sign;
    logic subtract;
    exp_t limit;
    logic sticky;
    window_t magnitude;
    window_t limit_mask;
  } stage5_t;

  logic [NumStages:1] valid_q;
  stage1_t stage1_d, stage1_q;
  stage2_t stage2_d, stage2_q;
  stage3_t stage3_d, stage3_q;
  stage4_t stage4_d, stage4_q;
  stage5_t stage5_d, stage5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-1:1], valid_i};
    end
  end

  // stage 1: unpack, operand selection, special results, product exponent
  operand_t op_a;
  operand_t op_b;
  operand_t op_s;
  operand_t op_c;
  /* verilator lint_off UNUSEDSIGNAL */
  // the zero flag of the addend is not needed
  operand_t op_addend;
  /* verilator lint_on UNUSEDSIGNAL */
  operand_t op_one;
  operand_t op_negative_zero;

  always_comb begin
    logic single;
    logic any_nan;
    logic any_signaling;
    logic zero_times_inf;
    logic product_inf;
    logic inf_minus_inf;
    exp_t offset;

    single = HasSingle && single_i;
    op_a = unpack(a_i, single);
    op_b = unpack(b_i, single);
    op_s = unpack(s_i, single);

    op_one = '0;
    op_one.exponent = single ? ExpW'(SingleBias) : ExpW'(Bias);
    op_one.significand = {1'b1, FracW'(0)};
    op_negative_zero = '0;
    op_negative_zero.sign = 1'b1;
    op_negative_zero.exponent = ExpW'(1);
    op_negative_zero.zero = 1'b1;

    // fadd and fsub multiply by one, fmul adds negative zero to keep the sign of zero
    unique case (opcode_i)
      OpFma:   op_c = op_s;
      OpFMul:  op_c = op_b;
      default: op_c = op_one;
    endcase
    op_addend = (opcode_i == OpFMul) ? op_negative_zero : op_b;
    op_addend.sign = op_addend.sign ^ (opcode_i == OpFSub);

    any_nan = op_a.nan || op_c.nan || op_addend.nan;
    any_signaling = op_a.signaling || op_c.signaling || op_addend.signaling;
    zero_times_inf = (op_a.zero && op_c.infinite) || (op_a.infinite && op_c.zero);
    product_inf = (op_a.infinite || op_c.infinite) && !any_nan && !zero_times_inf;
    inf_minus_inf = product_inf && op_addend.infinite && (op_a.sign ^ op_c.sign ^ op_addend.sign);

    stage1_d.single = single;
    stage1_d.special.nan = any_nan || zero_times_inf || inf_minus_inf;
    stage1_d.special.special = any_nan || zero_times_inf || product_inf || op_addend.infinite;
    stage1_d.special.sign = product_inf ? op_a.sign ^ op_c.sign : op_addend.sign;
    stage1_d.special.invalid = any_signaling || zero_times_inf || inf_minus_inf;

    offset = single ? SingleOffset : ProductOffset;
    stage1_d.sign_product = op_a.sign ^ op_c.sign;
    stage1_d.sign_addend = op_addend.sign;
    stage1_d.product_zero = op_a.zero || op_c.zero;
    stage1_d.exp_sum = exp_t'(op_a.exponent) + exp_t'(op_c.exponent);
    stage1_d.exp_addend = exp_t'(op_addend.exponent);
    stage1_d.exp_addend_offset = exp_t'(op_addend.exponent) - offset;
    stage1_d.exp_addend_far = exp_t'(op_addend.exponent) + (exp_t'(ShiftMax) - offset);
    stage1_d.sig_addend = op_addend.significand;

    mul_a_o = op_a.significand;
    mul_c_o = op_c.significand;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage1_q <= stage1_d;
    end
  end

  // stage 2: addend shift and normalization limit
  // the addend anchors the window when the product is zero or far below it, and the
  // compares run beside the subtraction to keep one adder in the stage
  always_comb begin
    logic [ShiftW-1:0] distance;
    exp_t exp_product;
    logic anchored;
    logic beyond;
    distance = ShiftW'(stage1_q.exp_sum - stage1_q.exp_addend_offset);
    exp_product = stage1_q.exp_sum + (stage1_q.single ? SingleOffset : ProductOffset);
    anchored = stage1_q.product_zero || (stage1_q.exp_sum <= stage1_q.exp_addend_offset);
    beyond = (stage1_q.exp_sum > stage1_q.exp_addend_far);

    stage2_d.single = stage1_q.single;
    stage2_d.special = stage1_q.special;
    stage2_d.sign_product = stage1_q.sign_product;
    stage2_d.sign_addend = stage1_q.sign_addend;
    stage2_d.subtract = stage1_q.sign_product ^ stage1_q.sign_addend;
    stage2_d.limit = anchored ? stage1_q.exp_addend : exp_product;
    if (anchored) begin
      stage2_d.shift = '0;
    end else if (beyond) begin
      stage2_d.shift = ShiftW'(ShiftMax);
    end else begin
      stage2_d.shift = distance;
    end
    stage2_d.sig_addend = stage1_q.sig_addend;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      stage2_q <= stage2_d;
    end
  end

  // stage 3: addend alignment, bits below the window fold into sticky
  always_comb begin
    logic [SigW-1:0] below_window;
    for (int unsigned position = 0; position < SigW; position++) begin
      below_window[position] = (stage2_q.shift > ShiftW'(AlignW - SigW + position));
    end

    stage3_d.single = stage2_q.single;
    stage3_d.special = stage2_q.special;
    stage3_d.sign_product = stage2_q.sign_product;
    stage3_d.sign_addend = stage2_q.sign_addend;
    stage3_d.subtract = stage2_q.subtract;
    stage3_d.limit = stage2_q.limit;
    stage3_d.aligned = {stage2_q.sig_addend, (AlignW - SigW)'(0)} >> stage2_q.shift;
    stage3_d.sticky = |(stage2_q.sig_addend & below_window);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      stage3_q <= stage3_d;
    end
  end

  // stage 4: merge the addend into the product rows, then chunk sums for carry in 0 and 1
  always_comb begin
    logic [SumW-1:0] row_sum;
    logic [SumW-1:0] row_carry;
    logic [SumW-1:0] row_addend;
    logic [SumW-1:0] merged_sum;
    logic [SumW-1:0] merged_carry;
    logic [WindowW-1:0] addend;

    row_sum = SumW'({product_sum_i, ProductLsb'(0)});
    row_carry = SumW'({product_carry_i, ProductLsb'(0)});
    addend = {1'b0, stage3_q.aligned};
    row_addend = stage3_q.subtract ? ~SumW'(addend) : SumW'(addend);
    merged_sum = row_sum ^ row_carry ^ row_addend;
    merged_carry = ((row_sum & row_carry) | (row_sum & row_addend) | (row_carry & row_addend)) << 1;

    stage4_d.single = stage3_q.single;
    stage4_d.special = stage3_q.special;
    stage4_d.sign_product = stage3_q.sign_product;
    stage4_d.sign_addend = stage3_q.sign_addend;
    stage4_d.subtract = stage3_q.subtract;
    stage4_d.limit = stage3_q.limit;
    stage4_d.sticky = stage3_q.sticky;
    for (int unsigned chunk = 0; chunk < NumChunks; chunk++) begin
      compound_t total;
      total = compound_add(merged_sum[chunk*ChunkW+:ChunkW], merged_carry[chunk*ChunkW+:ChunkW]);
      stage4_d.sum_zero[chunk] = total.sum_zero;
      stage4_d.sum_one[chunk] = total.sum_one;
      stage4_d.carry_zero[chunk] = total.carry_zero;
      stage4_d.carry_one[chunk] = total.carry_one;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      stage4_q <= stage4_d;
    end
  end

  // stage 5: carry select and magnitude
  // an effective subtraction with addend sticky is always positive, so it takes the sum
  // without the increment
  always_comb begin
    logic carry_zero;
    logic carry_one;
    window_t sum_zero;
    window_t sum_one;
    logic negative;

    carry_zero = 1'b0;
    carry_one = 1'b1;
    sum_zero = '0;
    sum_one = '0;
    for (int unsigned chunk = 0; chunk < NumChunks; chunk++) begin
      logic [ChunkW-1:0] chunk_zero;
      logic [ChunkW-1:0] chunk_one;
      chunk_zero = carry_zero ? stage4_q.sum_one[chunk] : stage4_q.sum_zero[chunk];
      chunk_one = carry_one ? stage4_q.sum_one[chunk] : stage4_q.sum_zero[chunk];
      sum_zero = sum_zero | (window_t'(chunk_zero) << (chunk * ChunkW));
      sum_one = sum_one | (window_t'(chunk_one) << (chunk * ChunkW));
      carry_zero = stage4_q.carry_zero[chunk] || (stage4_q.carry_one[chunk] && carry_zero);
      carry_one = stage4_q.carry_zero[chunk] || (stage4_q.carry_one[chunk] && carry_one);
    end
    negative = stage4_q.subtract && !stage4_q.sticky && sum_zero[WindowW-1];

    stage5_d.single = stage4_q.single;
    stage5_d.special = stage4_q.special;
    stage5_d.sign_product = stage4_q.sign_product;
    stage5_d.sign = negative ? stage4_q.sign_addend : stage4_q.sign_product;
    stage5_d.subtract = stage4_q.subtract;
    stage5_d.limit = stage4_q.limit;
    stage5_d.sticky = stage4_q.sticky;
    if (!stage4_q.subtract || stage4_q.sticky) begin
      stage5_d.magnitude = sum_zero;
    end else if (negative) begin
      stage5_d.magnitude = ~sum_zero;
    end else begin
      stage5_d.magnitude = sum_one;
    end

    // the normalization shift stops where the exponent reaches its minimum
    stage5_d.limit_mask = '0;
    if (stage4_q.limit < exp_t'(WindowW)) begin
      stage5_d.limit_mask[WindowW-1-int'(stage4_q.limit)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      stage5_q <= stage5_d;
    end
  end

  mpim_fma_round #(
      .SigW(SigW),
      .ExpW(ExpW),
      .HasSingle(HasSingle)
  ) u_round (
      .clk_i,
      .rst_ni,
      .valid_i(valid_q[5]),
      .single_i(stage5_q.single),
      .special_i(stage5_q.special.special),
      .special_nan_i(stage5_q.special.nan),
      .special_sign_i(stage5_q.special.sign),
      .special_invalid_i(stage5_q.special.invalid),
      .sign_product_i(stage5_q.sign_product),
      .sign_i(stage5_q.sign),
      .subtract_i(stage5_q.subtract),
      .limit_i(stage5_q.limit),
      .sticky_i(stage5_q.sticky),
      .magnitude_i(stage5_q.magnitude),
      .limit_mask_i(stage5_q.limit_mask),
      .result_o,
      .flags_o
  );

endmodule
