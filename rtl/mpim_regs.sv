module mpim_regs
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter bit FpEnable = 1'b1
) (
  input  logic clk_i,
  input  logic rst_ni,

  // apb slave
  input  logic [ApbAddrW-1:0] apb_paddr_i,
  input  logic                apb_psel_i,
  input  logic                apb_penable_i,
  input  logic                apb_pwrite_i,
  input  logic [ApbDataW-1:0] apb_pwdata_i,
  input  logic [3:0]          apb_pstrb_i,
  output logic                apb_pready_o,
  output logic [ApbDataW-1:0] apb_prdata_o,
  output logic                apb_pslverr_o,

  // sequencer
  output region_t [NumRegions-1:0] regs_seq_regions_o,
  output logic    [NumCtx-1:0]     regs_seq_ctx_enable_o,
  output sector_addr_t             regs_seq_ring_base_o,
  output logic    [4:0]            regs_seq_ring_size_log2_o,
  output logic    [31:0]           regs_seq_ring_consumer_o,
  output logic                     regs_seq_halt_clear_o,
  input  logic    [31:0]           seq_regs_ring_producer_i,
  input  logic                     seq_regs_halted_i,
  input  logic                     seq_regs_busy_i,
  input  logic    [CmdPtrW-1:0]    seq_regs_free_entries_i,
  input  logic                     seq_regs_ring_wait_i,
  input  logic                     seq_regs_record_posted_i,
  input  logic                     seq_regs_fault_taken_i,
  input  logic                     seq_regs_cancelled_i,
  input  logic                     seq_regs_write_error_i,

  // activity of the other units
  input  logic host_regs_refused_i,
  input  logic host_regs_held_i,
  input  logic fetch_regs_tag_stall_i,
  input  logic fetch_regs_slot_stall_i,
  input  logic lanes_regs_active_i,
  input  logic lanes_regs_operand_wait_i,
  input  logic wb_regs_stall_i,

  output logic irq_o
);

endmodule
