module mpim_vault_port
  import mpim_pkg::*;
#(
  parameter int unsigned EngineReadTags = DefEngineReadTags
) (
  input  logic clk_i,
  input  logic rst_ni,

  // vault axi master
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

  // host pieces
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

  // engine sector reads
  input  logic          fetch_vp_ar_valid_i,
  input  engine_rreq_t  fetch_vp_ar_i,
  output logic          vp_fetch_ar_ready_o,
  output logic          vp_fetch_r_valid_o,
  output engine_rdata_t vp_fetch_r_o,

  // engine sector writes
  input  logic         wb_vp_aw_valid_i,
  input  sector_addr_t wb_vp_aw_i,
  output logic         vp_wb_aw_ready_o,
  input  logic         wb_vp_w_valid_i,
  input  vault_w_t     wb_vp_w_i,
  output logic         vp_wb_w_ready_o,
  output logic         vp_wb_b_valid_o,
  output logic         vp_wb_b_err_o,

  // completion records
  input  logic        seq_vp_rec_valid_i,
  input  record_req_t seq_vp_rec_i,
  output logic        vp_seq_rec_ready_o,
  output logic        vp_seq_rec_done_valid_o,
  output record_rsp_t vp_seq_rec_done_o
);

endmodule
