module mpim_opbuf_arb #(
  parameter int unsigned NumReq = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [NumReq-1:0] req_i,
  input  logic              advance_i,
  output logic [NumReq-1:0] grant_o
);

  // The lowest request at or above the mask wins. The prefix is a shift-or
  // ladder rather than a borrow chain, so the grant is log-deep in NumReq.
  function automatic logic [NumReq-1:0] lowest_set(logic [NumReq-1:0] bits);
    logic [NumReq-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < NumReq; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic [NumReq-1:0] masked_grant;
  logic [NumReq-1:0] plain_grant;

  assign masked_req = req_i & mask_q;
  assign masked_grant = lowest_set(masked_req);
  assign plain_grant = lowest_set(req_i);
  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;

  // everything above the last winner goes first next time
  logic [NumReq-1:0] above;

  always_comb begin
    above = grant_o << 1;
    for (int unsigned shift = 1; shift < NumReq; shift = shift * 2) begin
      above = above | (above << shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (req_i != '0)) begin
      mask_q <= above;
    end
  end

endmodule
