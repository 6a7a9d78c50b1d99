module mpim_regs_checker
  import mpim_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [ApbAddrW-1:0] apb_paddr_i,
    input logic                      apb_psel_i,
    input logic                      apb_penable_i,
    input logic                      apb_pwrite_i,
    input logic       [ApbDataW-1:0] apb_pwdata_i,
    input logic       [         3:0] apb_pstrb_i,
    input logic                      apb_pready_o,
    input logic                      apb_pslverr_o,
    input logic       [         3:0] irq_status_q,
    input logic       [         3:0] irq_enable_q,
    input logic                      irq_o,
    input tag_limit_t                regs_fetch_tag_limit_o
);

  // master side of the protocol
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i |-> $past(
      apb_psel_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i |-> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ) && $stable(
      apb_pstrb_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i && apb_pready_o |=> !apb_penable_i);

  // slave side
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |-> apb_psel_i && apb_penable_i && apb_pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_ni) |-> !apb_pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(
      (irq_status_q & irq_enable_q) != '0
  ));

  assert property (@(posedge clk_i) !rst_ni |-> !apb_pready_o);

  // engine read-tag limit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regs_fetch_tag_limit_o != '0) && (regs_fetch_tag_limit_o <= tag_limit_t'(VaultReadTags)));

endmodule

bind mpim_regs mpim_regs_checker u_mpim_regs_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_paddr_i(apb_paddr_i),
    .apb_psel_i(apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i(apb_pwrite_i),
    .apb_pwdata_i(apb_pwdata_i),
    .apb_pstrb_i(apb_pstrb_i),
    .apb_pready_o(apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq_o(irq_o),
    .regs_fetch_tag_limit_o(regs_fetch_tag_limit_o)
);
