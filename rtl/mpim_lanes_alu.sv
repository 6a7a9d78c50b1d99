module mpim_lanes_alu
  import mpim_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic valid_i,

  input opcode_e    opcode_i,
  input etype_e     etype_i,
  input cond_e      cond_i,
  input beat_data_t a_i,
  input beat_data_t b_i,
  input beat_data_t s_i,

  output beat_data_t result_o,
  output fp_flags_t  flags_o
);

  localparam int unsigned HalfW = 32;
  localparam int unsigned WordW = 2 * HalfW;
  localparam int unsigned NumHalves = VaultDataW / HalfW;
  localparam int unsigned NumWords = VaultDataW / WordW;
  localparam int unsigned HalfShiftW = $clog2(HalfW);
  localparam int unsigned WordShiftW = $clog2(WordW);

  typedef logic [HalfW-1:0] half_t;
  typedef logic [WordW-1:0] word_t;

  function automatic half_t reverse_half(half_t value);
    half_t reversed;
    for (int unsigned bit_idx = 0; bit_idx < HalfW; bit_idx++) begin
      reversed[bit_idx] = value[HalfW-1-bit_idx];
    end
    return reversed;
  endfunction

  function automatic word_t reverse_word(word_t value);
    word_t reversed;
    for (int unsigned bit_idx = 0; bit_idx < WordW; bit_idx++) begin
      reversed[bit_idx] = value[WordW-1-bit_idx];
    end
    return reversed;
  endfunction

  // left shifts run through the right shifter on bit-reversed data
  function automatic half_t shift_half(half_t value, logic [HalfShiftW-1:0] amount, logic left,
                                       logic arith);
    half_t operand;
    half_t shifted;
    operand = left ? reverse_half(value) : value;
    shifted = half_t'({{HalfW{arith && value[HalfW-1]}}, operand} >> amount);
    return left ? reverse_half(shifted) : shifted;
  endfunction

  function automatic word_t shift_word(word_t value, logic [WordShiftW-1:0] amount, logic left,
                                       logic arith);
    word_t operand;
    word_t shifted;
    operand = left ? reverse_word(value) : value;
    shifted = word_t'({{WordW{arith && value[WordW-1]}}, operand} >> amount);
    return left ? reverse_word(shifted) : shifted;
  endfunction

  // stage 1: half-width sums and compares, shifts and logic
  logic wide;
  logic signed_cmp;
  logic subtract;
  logic shift_left;
  logic shift_arith;
  logic [NumHalves-1:0][HalfW:0] sum_d;
  logic [NumHalves-1:0] less_d;
  logic [NumHalves-1:0] equal_d;
  beat_data_t half_shift;
  beat_data_t word_shift;
  beat_data_t bitwise_d;

  assign wide = type_is_wide(etype_i);
  assign signed_cmp = type_is_signed(etype_i);
  assign subtract = (opcode_i == OpSub);
  assign shift_left = (opcode_i == OpSll);
  assign shift_arith = (opcode_i == OpSra);

  always_comb begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      half_t a_half;
      half_t b_half;
      half_t rhs;
      logic  upper;
      logic  carry_in;
      logic  signed_half;
      a_half = a_i[half*HalfW+:HalfW];
      b_half = b_i[half*HalfW+:HalfW];
      rhs = (opcode_i == OpCmpSel) ? s_i[half*HalfW+:HalfW] : b_half;
      upper = half[0];

      // the upper half of a 64-bit element takes its carry in stage 2
      carry_in = subtract && !(wide && upper);
      sum_d[half] = {1'b0, a_half} + {1'b0, subtract ? ~b_half : b_half} + (HalfW + 1)'(carry_in);

      signed_half = signed_cmp && (!wide || upper);
      less_d[half] = $signed({signed_half && a_half[HalfW-1], a_half}) <
          $signed({signed_half && rhs[HalfW-1], rhs});
      equal_d[half] = (a_half == rhs);

      half_shift[half*HalfW+:HalfW] =
          shift_half(a_half, b_half[HalfShiftW-1:0], shift_left, shift_arith);
    end

    for (int unsigned word = 0; word < NumWords; word++) begin
      word_shift[word*WordW+:WordW] =
          shift_word(a_i[word*WordW+:WordW], b_i[word*WordW+:WordShiftW], shift_left, shift_arith);
    end

    unique case (opcode_i)
      OpAnd:   bitwise_d = a_i & b_i;
      OpOr:    bitwise_d = a_i | b_i;
      OpXor:   bitwise_d = a_i ^ b_i;
      OpSll, OpSrl, OpSra: bitwise_d = wide ? word_shift : half_shift;
      default: bitwise_d = '0;
    endcase
  end

  opcode_e opcode_q;
  logic wide_q;
  cond_e cond_q;
  beat_data_t a_q;
  beat_data_t b_q;
  logic [NumHalves-1:0][HalfW:0] sum_q;
  logic [NumHalves-1:0] less_q;
  logic [NumHalves-1:0] equal_q;
  beat_data_t bitwise_q;

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      opcode_q <= opcode_i;
      wide_q <= wide;
      cond_q <= cond_i;
      a_q <= a_i;
      b_q <= b_i;
      sum_q <= sum_d;
      less_q <= less_d;
      equal_q <= equal_d;
      bitwise_q <= bitwise_d;
    end
  end

  // stage 2: carries and compares of 64-bit elements, result select
  beat_data_t result_d;

  always_comb begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      logic  upper;
      logic  carry;
      logic  less;
      logic  equal;
      logic  cond_true;
      logic  take_a;
      half_t sum;
      half_t select;
      upper = half[0];
      carry = wide_q && upper && sum_q[half&~1][HalfW];
      sum   = sum_q[half][HalfW-1:0] + half_t'(carry);

      if (wide_q) begin
        less  = less_q[half|1] || (equal_q[half|1] && less_q[half&~1]);
        equal = equal_q[half|1] && equal_q[half&~1];
      end else begin
        less  = less_q[half];
        equal = equal_q[half];
      end

      unique case (cond_q)
        CondEq:  cond_true = equal;
        CondNe:  cond_true = !equal;
        CondLt:  cond_true = less;
        CondLe:  cond_true = less || equal;
        CondGt:  cond_true = !less && !equal;
        CondGe:  cond_true = !less;
        default: cond_true = 1'b0;
      endcase

      unique case (opcode_q)
        OpMin:   take_a = less;
        OpMax:   take_a = !less;
        default: take_a = cond_true;
      endcase
      select = take_a ? a_q[half*HalfW+:HalfW] : b_q[half*HalfW+:HalfW];

      unique case (opcode_q)
        OpAdd, OpSub: result_d[half*HalfW+:HalfW] = sum;
        OpMin, OpMax, OpCmpSel: result_d[half*HalfW+:HalfW] = select;
        default: result_d[half*HalfW+:HalfW] = bitwise_q[half*HalfW+:HalfW];
      endcase
    end
  end

  beat_data_t result_q;

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      result_q <= result_d;
    end
  end

  // integer operations raise no flags
  assign result_o = result_q;
  assign flags_o  = '0;

endmodule
