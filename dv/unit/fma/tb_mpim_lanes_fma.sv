module tb_mpim_lanes_fma;
  import mpim_pkg::*;

  parameter int unsigned Latency = 10;
  localparam int unsigned MaxReports = 20;

  import "DPI-C" function void fma_ref_seed(longint unsigned seed);
  import "DPI-C" function void fma_ref_random(
    input int wide,
    output int opcode,
    output longint unsigned a,
    output longint unsigned b,
    output longint unsigned s
  );
  import "DPI-C" function int fma_ref_directed(
    input int index,
    input int wide,
    output int opcode,
    output longint unsigned a,
    output longint unsigned b,
    output longint unsigned s
  );
  import "DPI-C" function void fma_ref_eval(
    input int wide,
    input int opcode,
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned s,
    input int active,
    output longint unsigned result,
    output int flags
  );

  typedef struct {
    logic        wide;
    opcode_e     opcode;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] s;
    logic [1:0]  active;
    logic [63:0] result;
    fp_flags_t   flags;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid;
  logic wide;
  opcode_e opcode;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] s;
  logic [1:0] active;
  logic valid_out;
  logic [63:0] result;
  fp_flags_t flags;

  mpim_lanes_fma #(
      .Latency(Latency)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid),
      .wide_i(wide),
      .opcode_i(opcode),
      .a_i(a),
      .b_i(b),
      .s_i(s),
      .active_i(active),
      .valid_o(valid_out),
      .result_o(result),
      .flags_o(flags)
  );

  always #1 clk = !clk;

  expect_t pending[$];
  longint unsigned passed = 0;
  longint unsigned failed = 0;
  longint unsigned issued_wide = 0;
  longint unsigned issued_single = 0;
  longint unsigned random_wide = 0;
  longint unsigned random_single = 0;
  longint unsigned flag_count[4] = '{default: 0};
  longint unsigned subnormal_count = 0;
  longint unsigned zero_count = 0;
  int unsigned cycles_since_reset = 0;

  // compare at the output
  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
    if (rst_n && valid_out) begin
      if (pending.size() == 0) begin
        failed++;
        $display("ERROR: result without a pending operation");
      end else begin
        expect_t expected;
        expected = pending.pop_front();
        if (result === expected.result && flags === expected.flags) begin
          passed++;
        end else begin
          failed++;
          if (failed <= MaxReports) begin
            $display(
                "ERROR: %s op %h a %h b %h s %h active %b: got %h flags %b, expected %h flags %b",
                expected.wide ? "f64" : "f32x2", expected.opcode, expected.a, expected.b,
                expected.s, expected.active, result, flags, expected.result, expected.flags);
          end
        end
      end
    end
    if (rst_n && cycles_since_reset < Latency && valid_out) begin
      failed++;
      $display("ERROR: output valid %0d cycles after reset", cycles_since_reset);
    end
  end

  task automatic issue(input logic op_wide, input int op_code, input logic [63:0] op_a,
                       input logic [63:0] op_b, input logic [63:0] op_s);
    expect_t entry;
    longint unsigned reference;
    int reference_flags;
    entry.wide = op_wide;
    entry.opcode = opcode_e'(op_code[7:0]);
    entry.a = op_a;
    entry.b = op_b;
    entry.s = op_s;
    entry.active = ($urandom_range(7) == 0) ? 2'($urandom) : 2'b11;
    fma_ref_eval(int'(op_wide), op_code, op_a, op_b, op_s, int'(entry.active), reference,
                 reference_flags);
    entry.result = reference;
    entry.flags  = fp_flags_t'(reference_flags[3:0]);
    for (int flag = 0; flag < 4; flag++) begin
      if (reference_flags[flag]) flag_count[flag]++;
    end
    if (op_wide) begin
      if (reference[62:52] == '0) begin
        if (reference[51:0] == '0) zero_count++;
        else subnormal_count++;
      end
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (reference[32*half+23+:8] == '0) begin
          if (reference[32*half+:23] == '0) zero_count++;
          else subnormal_count++;
        end
      end
    end

    // bubbles with random junk on the inputs
    while ($urandom_range(
        15
    ) == 0) begin
      valid <= 1'b0;
      wide <= 1'($urandom);
      a <= {$urandom, $urandom};
      @(posedge clk);
    end
    valid <= 1'b1;
    wide <= op_wide;
    opcode <= entry.opcode;
    a <= op_a;
    b <= op_b;
    s <= op_s;
    active <= entry.active;
    pending.push_back(entry);
    if (op_wide) issued_wide++;
    else issued_single++;
    @(posedge clk);
  endtask

  task automatic reset_in_traffic();
    valid <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    pending.delete();
    rst_n <= 1'b1;
  endtask

  initial begin
    longint unsigned seed;
    longint unsigned random_ops;
    int op_code;
    logic [63:0] op_a;
    logic [63:0] op_b;
    logic [63:0] op_s;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("OPS=%d", random_ops)) random_ops = 1000000;
    fma_ref_seed(seed);
    void'($urandom(int'(seed)));

    valid = 1'b0;
    wide = 1'b0;
    opcode = OpFAdd;
    a = '0;
    b = '0;
    s = '0;
    active = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // directed: every combination of boundary operands, both formats
    for (int index = 0; fma_ref_directed(index, 1, op_code, op_a, op_b, op_s) != 0; index++) begin
      issue(1'b1, op_code, op_a, op_b, op_s);
      void'(fma_ref_directed(index, 0, op_code, op_a, op_b, op_s));
      issue(1'b0, op_code, op_a, op_b, op_s);
    end

    // random, formats interleaved, with one reset in the middle of the traffic
    while (random_wide < random_ops || random_single < random_ops) begin
      logic op_wide;
      if (random_wide >= random_ops) op_wide = 1'b0;
      else if (random_single >= random_ops) op_wide = 1'b1;
      else op_wide = 1'($urandom);
      fma_ref_random(int'(op_wide), op_code, op_a, op_b, op_s);
      issue(op_wide, op_code, op_a, op_b, op_s);
      if (op_wide) random_wide++;
      else random_single++;
      if (random_wide == random_ops / 2 && op_wide) begin
        reset_in_traffic();
      end
    end

    valid <= 1'b0;
    repeat (Latency + 2) @(posedge clk);
    if (pending.size() != 0) begin
      failed += pending.size();
      $display("ERROR: %0d operations never completed", pending.size());
    end
    $display("issued %0d binary64 and %0d binary32 pair operations, %0d and %0d of them random",
             issued_wide, issued_single, random_wide, random_single);
    $display("expected flags: invalid %0d, overflow %0d, underflow %0d, inexact %0d",
             flag_count[3], flag_count[2], flag_count[1], flag_count[0]);
    $display("expected elements: subnormal %0d, zero %0d", subnormal_count, zero_count);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
