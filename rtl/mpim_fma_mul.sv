module mpim_fma_mul #(
    localparam int unsigned OperandW = 56,
    localparam int unsigned ProductW = 2 * OperandW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic                single_i,
    input logic [OperandW-1:0] a_i,
    input logic [OperandW-1:0] c_i,

    output logic [ProductW-1:0] sum_o,
    output logic [ProductW-1:0] carry_o
);

  localparam int unsigned DigitW = 16;
  localparam int unsigned NumDigits = 4;
  localparam int unsigned TopDigitW = OperandW - (NumDigits - 1) * DigitW;
  localparam int unsigned PartialW = 2 * DigitW;
  localparam int unsigned NumRows = 7;
  localparam int unsigned EvenRows = 3;

  typedef logic [ProductW-1:0] row_t;

  typedef struct packed {
    row_t sum;
    row_t carry;
  } pair_t;

  function automatic logic [DigitW-1:0] digit(logic [OperandW-1:0] value, int unsigned index);
    if (index == NumDigits - 1) begin
      return DigitW'(value[OperandW-1-:TopDigitW]);
    end
    return value[index*DigitW+:DigitW];
  endfunction

  function automatic pair_t compress(row_t x, row_t y, row_t z);
    pair_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  // stage 1: operands
  logic single_q1;
  logic [OperandW-1:0] a_q;
  logic [OperandW-1:0] c_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      single_q1 <= single_i;
      a_q <= a_i;
      c_q <= c_i;
    end
  end

  // stage 2: 16x16 digit products
  logic single_q2;
  logic [NumDigits-1:0][NumDigits-1:0][PartialW-1:0] partial_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      single_q2 <= single_q1;
      for (int unsigned i = 0; i < NumDigits; i++) begin
        for (int unsigned j = 0; j < NumDigits; j++) begin
          partial_q[i][j] <= PartialW'(digit(a_q, i)) * PartialW'(digit(c_q, j));
        end
      end
    end
  end

  // stage 3: compress to two rows
  // the binary32 products use only the diagonal digit blocks, so the cross products are
  // dropped and the halves land in bits 47:0 and 111:64
  row_t [NumRows-1:0] rows;
  pair_t level1_low;
  pair_t level1_high;
  pair_t level2;
  pair_t level3;
  pair_t level4;

  always_comb begin
    rows = '0;
    for (int unsigned i = 0; i < NumDigits; i++) begin
      for (int unsigned j = 0; j < NumDigits; j++) begin
        int unsigned weight;
        int unsigned first;
        int unsigned row;
        logic keep;
        weight = i + j;
        first = (weight > NumDigits - 1) ? weight - (NumDigits - 1) : 0;
        // products of equal weight parity never overlap, so each row holds one per weight
        row = weight[0] ? EvenRows + i - first : i - first;
        keep = !single_q2 || ((i >> 1) == (j >> 1));
        if (keep) begin
          rows[row] = rows[row] | (row_t'(partial_q[i][j]) << (weight * DigitW));
        end
      end
    end

    level1_low = compress(rows[0], rows[1], rows[2]);
    level1_high = compress(rows[3], rows[4], rows[5]);
    level2 = compress(level1_low.sum, level1_low.carry, level1_high.sum);
    level3 = compress(level2.sum, level2.carry, level1_high.carry);
    level4 = compress(level3.sum, level3.carry, rows[6]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      sum_o   <= level4.sum;
      carry_o <= level4.carry;
    end
  end

endmodule
