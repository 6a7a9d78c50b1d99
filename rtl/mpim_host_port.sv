module mpim_host_port
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter logic [AddrW-1:0] ApertureBase = DefApertureBase
) (
  input  logic clk_i,
  input  logic rst_ni,

  // host axi slave
  input  host_ax_t host_aw_i,
  input  logic     host_aw_valid_i,
  output logic     host_aw_ready_o,
  input  host_w_t  host_w_i,
  input  logic     host_w_valid_i,
  output logic     host_w_ready_o,
  output host_b_t  host_b_o,
  output logic     host_b_valid_o,
  input  logic     host_b_ready_i,
  input  host_ax_t host_ar_i,
  input  logic     host_ar_valid_i,
  output logic     host_ar_ready_o,
  output host_r_t  host_r_o,
  output logic     host_r_valid_o,
  input  logic     host_r_ready_i,

  // descriptors to the sequencer
  output logic        host_seq_desc_valid_o,
  output descriptor_t host_seq_desc_o,
  input  logic        seq_host_desc_ready_i,

  // sector pieces to the vault ports
  output logic         [NumPorts-1:0] host_vp_ar_valid_o,
  output piece_req_t   [NumPorts-1:0] host_vp_ar_o,
  input  logic         [NumPorts-1:0] vp_host_ar_ready_i,
  input  logic         [NumPorts-1:0] vp_host_r_valid_i,
  input  piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  output logic         [NumPorts-1:0] host_vp_r_ready_o,
  output logic         [NumPorts-1:0] host_vp_aw_valid_o,
  output piece_req_t   [NumPorts-1:0] host_vp_aw_o,
  input  logic         [NumPorts-1:0] vp_host_aw_ready_i,
  output logic         [NumPorts-1:0] host_vp_w_valid_o,
  output vault_w_t     [NumPorts-1:0] host_vp_w_o,
  input  logic         [NumPorts-1:0] vp_host_w_ready_i,
  input  logic         [NumPorts-1:0] vp_host_b_valid_i,
  input  piece_wrsp_t  [NumPorts-1:0] vp_host_b_i,

  // activity for the counters
  output logic host_regs_refused_o,
  output logic host_regs_held_o
);

endmodule
