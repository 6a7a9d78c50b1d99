module mpim_opbuf
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve
) (
  input  logic clk_i,
  input  logic rst_ni,

  // allocation and fills, one walker per bank
  input  logic        [NumPorts-1:0] fetch_opbuf_alloc_valid_i,
  input  slot_alloc_t [NumPorts-1:0] fetch_opbuf_alloc_i,
  output logic        [NumPorts-1:0] opbuf_fetch_alloc_ready_o,
  output slot_idx_t   [NumPorts-1:0] opbuf_fetch_alloc_slot_o,
  input  logic        [NumPorts-1:0] fetch_opbuf_fill_valid_i,
  input  slot_fill_t  [NumPorts-1:0] fetch_opbuf_fill_i,

  // lane lookups (a and b), reads (a and b per slice), result writes
  input  logic             [1:0] lanes_opbuf_lookup_valid_i,
  input  slot_lookup_t     [1:0] lanes_opbuf_lookup_i,
  output logic             [1:0] opbuf_lanes_lookup_ready_o,
  output logic             [1:0] opbuf_lanes_lookup_rsp_valid_o,
  output slot_lookup_rsp_t [1:0] opbuf_lanes_lookup_rsp_o,

  input  logic       [2*NumLaneSlices-1:0] lanes_opbuf_rd_valid_i,
  input  buf_rreq_t  [2*NumLaneSlices-1:0] lanes_opbuf_rd_i,
  output logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_ready_o,
  output logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_valid_o,
  output beat_data_t [2*NumLaneSlices-1:0] opbuf_lanes_rd_data_o,

  input  logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_i,
  input  buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_i,
  output logic      [NumLaneSlices-1:0] opbuf_lanes_wr_ready_o,

  input  logic      lanes_opbuf_result_ready_valid_i,
  input  slot_ref_t lanes_opbuf_result_ready_i,

  // writeback lookups and reads, one requester per port
  input  logic             [NumPorts-1:0] wb_opbuf_lookup_valid_i,
  input  slot_lookup_t     [NumPorts-1:0] wb_opbuf_lookup_i,
  output logic             [NumPorts-1:0] opbuf_wb_lookup_ready_o,
  output logic             [NumPorts-1:0] opbuf_wb_lookup_rsp_valid_o,
  output slot_lookup_rsp_t [NumPorts-1:0] opbuf_wb_lookup_rsp_o,

  input  logic       [NumPorts-1:0] wb_opbuf_rd_valid_i,
  input  buf_rreq_t  [NumPorts-1:0] wb_opbuf_rd_i,
  output logic       [NumPorts-1:0] opbuf_wb_rd_ready_o,
  output logic       [NumPorts-1:0] opbuf_wb_rd_valid_o,
  output beat_data_t [NumPorts-1:0] opbuf_wb_rd_data_o
);

endmodule
