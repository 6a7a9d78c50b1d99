module mpim_lanes_fma_checker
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

    input logic             valid_o,
    input logic      [63:0] result_o,
    input fp_flags_t        flags_o
);

  // reset history, so that properties never span a reset
  logic [Latency:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[Latency-1:0], 1'b1};
    end
  end

  // inputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {wide_i, opcode_i, a_i, b_i, s_i, active_i}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> opcode_i inside {OpFAdd, OpFSub, OpFMul, OpFma});

  // fixed latency, nothing created or lost
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q[Latency] |-> (valid_o == $past(
      valid_i, Latency
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !settled_q[Latency-1] |-> !valid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {result_o, flags_o}
  ));

  // flags of elements outside the length never appear
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && (active_i == 2'b00) |-> ##Latency (flags_o == '0));

  // underflow and overflow are always inexact, and one element never raises both
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && (flags_o.underflow || flags_o.overflow) |-> flags_o.inexact);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && (wide_i || active_i != 2'b11) ##Latency valid_o
                   |-> !(flags_o.underflow && flags_o.overflow));

  // every NaN result is the canonical one
  logic double_nan;
  logic low_nan;
  logic high_nan;

  assign double_nan = (&result_o[62:52]) && (result_o[51:0] != '0);
  assign low_nan = (&result_o[30:23]) && (result_o[22:0] != '0);
  assign high_nan = (&result_o[62:55]) && (result_o[54:32] != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && wide_i ##Latency valid_o && double_nan
                   |-> (result_o == 64'h7FF8_0000_0000_0000));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && !wide_i ##Latency valid_o && low_nan
                   |-> (result_o[31:0] == 32'h7FC0_0000));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && !wide_i ##Latency valid_o && high_nan
                   |-> (result_o[63:32] == 32'h7FC0_0000));

endmodule

bind mpim_lanes_fma mpim_lanes_fma_checker #(.Latency(Latency)) u_mpim_lanes_fma_checker (.*);
