module mpim_fma_round
  import mpim_pkg::*;
#(
    parameter int unsigned SigW = 53,
    parameter int unsigned ExpW = 11,
    parameter bit HasSingle = 1'b1,
    localparam int unsigned DataW = ExpW + SigW,
    localparam int unsigned WindowW = 3 * SigW + 6,
    localparam int unsigned IntExpW = ExpW + 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      valid_i,
    input logic                      single_i,
    input logic                      special_i,
    input logic                      special_nan_i,
    input logic                      special_sign_i,
    input logic                      special_invalid_i,
    input logic                      sign_product_i,
    input logic                      sign_i,
    input logic                      subtract_i,
    input logic signed [IntExpW-1:0] limit_i,
    input logic                      sticky_i,
    input logic        [WindowW-1:0] magnitude_i,
    input logic        [WindowW-1:0] limit_mask_i,

    output logic      [DataW-1:0] result_o,
    output fp_flags_t             flags_o
);

  localparam int unsigned NumStages = 3;
  localparam int unsigned FracW = SigW - 1;
  localparam int unsigned PackW = ExpW + FracW;

  localparam int unsigned SingleExpW = 8;
  localparam int unsigned SingleFracW = 23;
  localparam int unsigned SinglePackW = SingleExpW + SingleFracW;

  localparam int unsigned ShiftW = $clog2(WindowW + 1);
  localparam int unsigned LzcLevels = ShiftW;
  localparam int unsigned LzcW = 1 << LzcLevels;

  typedef logic signed [IntExpW-1:0] exp_t;
  typedef logic [WindowW-1:0] window_t;

  localparam int unsigned FieldMax = (1 << ExpW) - 1;
  localparam int unsigned SingleFieldMax = 255;

  localparam logic [DataW-1:0] NanNative = {1'b0, {ExpW{1'b1}}, 1'b1, {(FracW - 1) {1'b0}}};
  localparam logic [31:0] NanSingle = 32'h7FC0_0000;

  // prefix-and incrementer, so that the carry into the exponent takes log2 levels
  function automatic logic [PackW-1:0] increment(logic [PackW-1:0] value, logic enable);
    logic [PackW-1:0] carry;
    carry = {value[PackW-2:0], enable};
    for (int unsigned span = 1; span < PackW; span = span * 2) begin
      for (int unsigned position = PackW - 1; position >= span; position--) begin
        carry[position] = carry[position] && carry[position-span];
      end
    end
    return value ^ carry;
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
    logic sign;
    exp_t limit;
    logic sticky;
    window_t magnitude;
    logic [ShiftW-1:0] shift;
  } stage6_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign;
    exp_t exponent;
    logic sticky;
    window_t magnitude;
    logic [3:0] shift_fine;
  } stage7_t;

  typedef struct packed {
    logic single;
    special_t special;
    logic sign;
    logic [PackW-1:0] packed_value;
    logic round_up;
    logic inexact;
    logic tiny;
    logic overflow;
  } stage8_t;

  logic [NumStages:1] valid_q;
  stage6_t stage6_d, stage6_q;
  stage7_t stage7_d, stage7_q;
  stage8_t stage8_d, stage8_q;
  logic [DataW-1:0] result_d, result_q;
  fp_flags_t flags_d, flags_q;
  special_t special;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-1:1], valid_i};
    end
  end

  assign special = '{
          special: special_i,
          nan: special_nan_i,
          sign: special_sign_i,
          invalid: special_invalid_i
      };

  // stage 6: leading zero count, floored by the limit mask
  always_comb begin
    logic [LzcW-1:0] leaves;
    logic found[LzcLevels+1][LzcW];
    logic [LzcLevels-1:0] count[LzcLevels+1][LzcW];
    logic exact_zero;

    leaves = {magnitude_i | limit_mask_i, 1'b1, (LzcW - WindowW - 1)'(0)};
    found  = '{default: '0};
    count  = '{default: '0};
    for (int unsigned node = 0; node < LzcW; node++) begin
      found[0][node] = leaves[node];
    end
    for (int unsigned level = 1; level <= LzcLevels; level++) begin
      for (int unsigned node = 0; node < (LzcW >> level); node++) begin
        logic upper_found;
        upper_found = found[level-1][2*node+1];
        found[level][node] = upper_found || found[level-1][2*node];
        count[level][node] = count[level-1][upper_found?2*node+1 : 2*node];
        count[level][node][level-1] = !upper_found;
      end
    end

    exact_zero = (magnitude_i == '0) && !sticky_i;

    stage6_d.single = single_i;
    stage6_d.special = special;
    stage6_d.sign = exact_zero ? sign_product_i && !subtract_i : sign_i;
    stage6_d.limit = limit_i;
    stage6_d.sticky = sticky_i;
    stage6_d.magnitude = magnitude_i;
    stage6_d.shift = ShiftW'(count[LzcLevels][0]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage6_q <= stage6_d;
    end
  end

  // stage 7: normalize by multiples of 16
  always_comb begin
    stage7_d.single = stage6_q.single;
    stage7_d.special = stage6_q.special;
    stage7_d.sign = stage6_q.sign;
    stage7_d.exponent = stage6_q.limit + exp_t'(1) - exp_t'(stage6_q.shift);
    stage7_d.sticky = stage6_q.sticky;
    stage7_d.magnitude = stage6_q.magnitude << {stage6_q.shift[ShiftW-1:4], 4'b0};
    stage7_d.shift_fine = stage6_q.shift[3:0];
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      stage7_q <= stage7_d;
    end
  end

  // stage 8: finish the shift, take guard bits, decide rounding
  always_comb begin
    window_t normalized;
    logic hidden;
    logic [FracW-1:0] fraction;
    logic lsb;
    logic round;
    logic round_next;
    logic sticky;
    logic all_ones;
    logic overflow;
    logic [ExpW-1:0] field;

    normalized = stage7_q.magnitude << stage7_q.shift_fine;
    hidden = normalized[WindowW-1];
    fraction = normalized[WindowW-2-:FracW];

    if (HasSingle && stage7_q.single) begin
      lsb = normalized[WindowW-1-SingleFracW];
      round = normalized[WindowW-2-SingleFracW];
      round_next = normalized[WindowW-3-SingleFracW];
      sticky = stage7_q.sticky || (normalized[WindowW-4-SingleFracW:0] != '0);
      all_ones = &fraction[FracW-1-:SingleFracW];
      overflow = hidden && (stage7_q.exponent >= exp_t'(SingleFieldMax));
    end else begin
      lsb = normalized[WindowW-1-FracW];
      round = normalized[WindowW-2-FracW];
      round_next = normalized[WindowW-3-FracW];
      sticky = stage7_q.sticky || (normalized[WindowW-4-FracW:0] != '0);
      all_ones = &fraction;
      overflow = hidden && (stage7_q.exponent >= exp_t'(FieldMax));
    end
    field = hidden ? stage7_q.exponent[ExpW-1:0] : '0;

    stage8_d.single = stage7_q.single;
    stage8_d.special = stage7_q.special;
    stage8_d.sign = stage7_q.sign;
    if (HasSingle && stage7_q.single) begin
      stage8_d.packed_value = PackW'({field[SingleExpW-1:0], fraction[FracW-1-:SingleFracW]});
    end else begin
      stage8_d.packed_value = {field, fraction};
    end
    stage8_d.round_up = round && (lsb || round_next || sticky);
    stage8_d.inexact = round || round_next || sticky;
    // tiny after rounding unless full precision would round up to the minimum normal
    stage8_d.tiny = !hidden && !(all_ones && round && round_next);
    stage8_d.overflow = overflow;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      stage8_q <= stage8_d;
    end
  end

  // stage 9: round, detect overflow, substitute special results
  always_comb begin
    logic [PackW-1:0] rounded;
    logic overflow;
    logic single;

    single  = HasSingle && stage8_q.single;
    rounded = increment(stage8_q.packed_value, stage8_q.round_up);
    if (single) begin
      overflow = stage8_q.overflow || (&rounded[SinglePackW-1-:SingleExpW]);
    end else begin
      overflow = stage8_q.overflow || (&rounded[PackW-1-:ExpW]);
    end

    flags_d = '0;
    if (stage8_q.special.special) begin
      flags_d.invalid = stage8_q.special.invalid;
      if (stage8_q.special.nan) begin
        result_d = single ? DataW'(NanSingle) : NanNative;
      end else if (single) begin
        result_d = DataW'({stage8_q.special.sign, {SingleExpW{1'b1}}, SingleFracW'(0)});
      end else begin
        result_d = {stage8_q.special.sign, {ExpW{1'b1}}, FracW'(0)};
      end
    end else if (overflow) begin
      flags_d.overflow = 1'b1;
      flags_d.inexact  = 1'b1;
      if (single) begin
        result_d = DataW'({stage8_q.sign, {SingleExpW{1'b1}}, SingleFracW'(0)});
      end else begin
        result_d = {stage8_q.sign, {ExpW{1'b1}}, FracW'(0)};
      end
    end else begin
      flags_d.inexact   = stage8_q.inexact;
      flags_d.underflow = stage8_q.inexact && stage8_q.tiny;
      if (single) begin
        result_d = DataW'({stage8_q.sign, rounded[SinglePackW-1:0]});
      end else begin
        result_d = {stage8_q.sign, rounded};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      result_q <= result_d;
      flags_q  <= flags_d;
    end
  end

  assign result_o = result_q;
  assign flags_o  = flags_q;

endmodule
