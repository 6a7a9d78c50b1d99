module mpim_lanes_fma
  import mpim_pkg::*;
#(
    parameter int unsigned Latency = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           valid_i,
    input logic           wide_i,
    input opcode_e        opcode_i,
    input logic    [63:0] a_i,
    input logic    [63:0] b_i,
    input logic    [63:0] s_i,
    input logic    [ 1:0] active_i,

    output logic             valid_o,
    output logic      [63:0] result_o,
    output fp_flags_t        flags_o
);

  localparam int unsigned DoubleSigW = 53;
  localparam int unsigned SingleSigW = 24;
  localparam int unsigned DoubleProductW = 2 * DoubleSigW;
  localparam int unsigned SingleProductW = 2 * SingleSigW;
  localparam int unsigned SingleFill = DoubleSigW - SingleSigW;
  localparam int unsigned MulOperandW = 56;
  localparam int unsigned MulProductW = 2 * MulOperandW;
  localparam int unsigned HighProductLsb = 64;
  localparam int unsigned PathLatency = 9;
  localparam int unsigned MergeStage = PathLatency + 1;

  if (Latency < MergeStage) begin : gen_latency_check
    $error("mpim_lanes_fma needs a latency of at least %0d", MergeStage);
  end

  typedef struct packed {
    logic wide;
    logic [1:0] active;
  } mode_t;

  logic [Latency:1] valid_q;
  mode_t [MergeStage-1:1] mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mode_q[1] <= '{wide: wide_i, active: active_i};
    end
    for (int unsigned stage = 2; stage < MergeStage; stage++) begin
      if (valid_q[stage-1]) begin
        mode_q[stage] <= mode_q[stage-1];
      end
    end
  end

  // the binary64 path also carries the low binary32, the high binary32 has its own path
  logic [DoubleSigW-1:0] low_mul_a;
  logic [DoubleSigW-1:0] low_mul_c;
  logic [SingleSigW-1:0] high_mul_a;
  logic [SingleSigW-1:0] high_mul_c;
  logic [MulProductW-1:0] product_sum;
  logic [MulProductW-1:0] product_carry;
  logic [DoubleProductW-1:0] low_product_sum;
  logic [DoubleProductW-1:0] low_product_carry;
  logic [63:0] low_result;
  logic [31:0] high_result;
  fp_flags_t low_flags;
  fp_flags_t high_flags;

  mpim_fma_path #(
      .SigW(DoubleSigW),
      .ExpW(11),
      .HasSingle(1'b1)
  ) u_low_path (
      .clk_i,
      .rst_ni,
      .valid_i(valid_i),
      .single_i(!wide_i),
      .opcode_i(opcode_i),
      .a_i(a_i),
      .b_i(b_i),
      .s_i(s_i),
      .mul_a_o(low_mul_a),
      .mul_c_o(low_mul_c),
      .product_sum_i(low_product_sum),
      .product_carry_i(low_product_carry),
      .result_o(low_result),
      .flags_o(low_flags)
  );

  mpim_fma_path #(
      .SigW(SingleSigW),
      .ExpW(8),
      .HasSingle(1'b0)
  ) u_high_path (
      .clk_i,
      .rst_ni,
      .valid_i(valid_i && !wide_i),
      .single_i(1'b0),
      .opcode_i(opcode_i),
      .a_i(a_i[63:32]),
      .b_i(b_i[63:32]),
      .s_i(s_i[63:32]),
      .mul_a_o(high_mul_a),
      .mul_c_o(high_mul_c),
      .product_sum_i(product_sum[HighProductLsb+:SingleProductW]),
      .product_carry_i(product_carry[HighProductLsb+:SingleProductW]),
      .result_o(high_result),
      .flags_o(high_flags)
  );

  // shared multiplier, binary32 significands on the diagonal digits
  logic [MulOperandW-1:0] mul_a;
  logic [MulOperandW-1:0] mul_c;

  assign mul_a = wide_i ? MulOperandW'(low_mul_a) :
      {high_mul_a, 8'b0, low_mul_a[DoubleSigW-1-:SingleSigW]};
  assign mul_c = wide_i ? MulOperandW'(low_mul_c) :
      {high_mul_c, 8'b0, low_mul_c[DoubleSigW-1-:SingleSigW]};

  mpim_fma_mul u_mul (
      .clk_i,
      .rst_ni,
      .valid_i(valid_i),
      .single_i(!wide_i),
      .a_i(mul_a),
      .c_i(mul_c),
      .sum_o(product_sum),
      .carry_o(product_carry)
  );

  assign low_product_sum = mode_q[3].wide ? product_sum[DoubleProductW-1:0] :
      {product_sum[SingleProductW-1:0], (2 * SingleFill)'(0)};
  assign low_product_carry = mode_q[3].wide ? product_carry[DoubleProductW-1:0] :
      {product_carry[SingleProductW-1:0], (2 * SingleFill)'(0)};

  // merge, flags only from elements within the length
  logic [Latency:MergeStage][63:0] result_q;
  fp_flags_t [Latency:MergeStage] flags_q;
  logic [63:0] merged_result;
  fp_flags_t merged_flags;
  mode_t last_mode;

  assign last_mode = mode_q[MergeStage-1];
  assign merged_result = last_mode.wide ? low_result : {high_result, low_result[31:0]};
  assign merged_flags = (last_mode.active[0] ? low_flags : '0) |
      (!last_mode.wide && last_mode.active[1] ? high_flags : '0);

  always_ff @(posedge clk_i) begin
    if (valid_q[MergeStage-1]) begin
      result_q[MergeStage] <= merged_result;
      flags_q[MergeStage]  <= merged_flags;
    end
    for (int unsigned stage = MergeStage + 1; stage <= Latency; stage++) begin
      if (valid_q[stage-1]) begin
        result_q[stage] <= result_q[stage-1];
        flags_q[stage]  <= flags_q[stage-1];
      end
    end
  end

  assign valid_o  = valid_q[Latency];
  assign result_o = result_q[Latency];
  assign flags_o  = flags_q[Latency];

endmodule
