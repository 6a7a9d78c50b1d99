module mpim_vault_port_reset_env
  import mpim_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  output vault_ax_t vault_aw_o,
  output logic      vault_aw_valid_o,
  input  logic      vault_aw_ready_i,
  output vault_w_t  vault_w_o,
  output logic      vault_w_valid_o,
  input  logic      vault_w_ready_i,
  input  vault_b_t  vault_b_i,
  input  logic      vault_b_valid_i,
  output logic      vault_b_ready_o,
  output vault_ax_t vault_ar_o,
  output logic      vault_ar_valid_o,
  input  logic      vault_ar_ready_i,
  input  vault_r_t  vault_r_i,
  input  logic      vault_r_valid_i,
  output logic      vault_r_ready_o,

  input  logic         host_vp_ar_valid_i,
  input  piece_req_t   host_vp_ar_i,
  output logic         vp_host_ar_ready_o,
  output logic         vp_host_r_valid_o,
  output piece_rdata_t vp_host_r_o,
  input  logic         host_vp_r_ready_i,
  input  logic         host_vp_aw_valid_i,
  input  piece_req_t   host_vp_aw_i,
  output logic         vp_host_aw_ready_o,
  input  logic         host_vp_w_valid_i,
  input  vault_w_t     host_vp_w_i,
  output logic         vp_host_w_ready_o,
  output logic         vp_host_b_valid_o,
  output piece_wrsp_t  vp_host_b_o,

  input  logic          fetch_vp_ar_valid_i,
  input  engine_rreq_t  fetch_vp_ar_i,
  output logic          vp_fetch_ar_ready_o,
  output logic          vp_fetch_r_valid_o,
  output engine_rdata_t vp_fetch_r_o,

  input  logic         wb_vp_aw_valid_i,
  input  sector_addr_t wb_vp_aw_i,
  output logic         vp_wb_aw_ready_o,
  input  logic         wb_vp_w_valid_i,
  input  vault_w_t     wb_vp_w_i,
  output logic         vp_wb_w_ready_o,
  output logic         vp_wb_b_valid_o,
  output logic         vp_wb_b_err_o,

  input  logic        seq_vp_rec_valid_i,
  input  record_req_t seq_vp_rec_i,
  output logic        vp_seq_rec_ready_o,
  output logic        vp_seq_rec_done_valid_o,
  output record_rsp_t vp_seq_rec_done_o,

  input logic fetch_vp_r_ready_i
);

  logic env_started_q = 1'b0;
  logic env_rst_n;
  logic env_out_of_reset_q;
  logic env_host_ar_valid;

  // the proof starts in reset, so only states reachable from reset are compared
  always_ff @(posedge clk_i) begin
    env_started_q <= 1'b1;
  end

  assign env_rst_n = rst_ni && env_started_q;

  // mpim_host_read drives host_vp_ar_valid_o from rhaz_valid_q, which resets
  // low, so no host read piece reaches a vault port in the first cycle after reset
  always_ff @(posedge clk_i or negedge env_rst_n) begin
    if (!env_rst_n) begin
      env_out_of_reset_q <= 1'b0;
    end else begin
      env_out_of_reset_q <= 1'b1;
    end
  end

  assign env_host_ar_valid = host_vp_ar_valid_i && env_out_of_reset_q;

  mpim_vault_port u_vault_port (
    .clk_i(clk_i),
    .rst_ni(env_rst_n),
    .vault_aw_o(vault_aw_o),
    .vault_aw_valid_o(vault_aw_valid_o),
    .vault_aw_ready_i(vault_aw_ready_i),
    .vault_w_o(vault_w_o),
    .vault_w_valid_o(vault_w_valid_o),
    .vault_w_ready_i(vault_w_ready_i),
    .vault_b_i(vault_b_i),
    .vault_b_valid_i(vault_b_valid_i),
    .vault_b_ready_o(vault_b_ready_o),
    .vault_ar_o(vault_ar_o),
    .vault_ar_valid_o(vault_ar_valid_o),
    .vault_ar_ready_i(vault_ar_ready_i),
    .vault_r_i(vault_r_i),
    .vault_r_valid_i(vault_r_valid_i),
    .vault_r_ready_o(vault_r_ready_o),
    .host_vp_ar_valid_i(env_host_ar_valid),
    .host_vp_ar_i(host_vp_ar_i),
    .vp_host_ar_ready_o(vp_host_ar_ready_o),
    .vp_host_r_valid_o(vp_host_r_valid_o),
    .vp_host_r_o(vp_host_r_o),
    .host_vp_r_ready_i(host_vp_r_ready_i),
    .host_vp_aw_valid_i(host_vp_aw_valid_i),
    .host_vp_aw_i(host_vp_aw_i),
    .vp_host_aw_ready_o(vp_host_aw_ready_o),
    .host_vp_w_valid_i(host_vp_w_valid_i),
    .host_vp_w_i(host_vp_w_i),
    .vp_host_w_ready_o(vp_host_w_ready_o),
    .vp_host_b_valid_o(vp_host_b_valid_o),
    .vp_host_b_o(vp_host_b_o),
    .fetch_vp_ar_valid_i(fetch_vp_ar_valid_i),
    .fetch_vp_ar_i(fetch_vp_ar_i),
    .vp_fetch_ar_ready_o(vp_fetch_ar_ready_o),
    .vp_fetch_r_valid_o(vp_fetch_r_valid_o),
    .vp_fetch_r_o(vp_fetch_r_o),
    .wb_vp_aw_valid_i(wb_vp_aw_valid_i),
    .wb_vp_aw_i(wb_vp_aw_i),
    .vp_wb_aw_ready_o(vp_wb_aw_ready_o),
    .wb_vp_w_valid_i(wb_vp_w_valid_i),
    .wb_vp_w_i(wb_vp_w_i),
    .vp_wb_w_ready_o(vp_wb_w_ready_o),
    .vp_wb_b_valid_o(vp_wb_b_valid_o),
    .vp_wb_b_err_o(vp_wb_b_err_o),
    .seq_vp_rec_valid_i(seq_vp_rec_valid_i),
    .seq_vp_rec_i(seq_vp_rec_i),
    .vp_seq_rec_ready_o(vp_seq_rec_ready_o),
    .vp_seq_rec_done_valid_o(vp_seq_rec_done_valid_o),
    .vp_seq_rec_done_o(vp_seq_rec_done_o),
    .fetch_vp_r_ready_i(fetch_vp_r_ready_i)
  );

endmodule
