module mpim_rr_arb #(
  parameter int unsigned NumReq = 2,
  localparam int unsigned IdxW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic [NumReq-1:0] req_i,
  input  logic              advance_i,
  output logic [NumReq-1:0] grant_o,
  output logic [IdxW-1:0]   grant_idx_o,
  output logic              grant_valid_o
);

  // requests at or above the mask win first, so the last winner goes last
  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic [NumReq-1:0] masked_grant;
  logic [NumReq-1:0] plain_grant;

  assign masked_req = req_i & mask_q;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant = req_i & ~(req_i - 1'b1);
  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid_o = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned req = 0; req < NumReq; req++) begin
      if (grant_o[req]) begin
        grant_idx_o = IdxW'(req);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

endmodule
