module mpim_opbuf
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve
) (
  input logic clk_i,
  input logic rst_ni,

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

  input logic      lanes_opbuf_result_ready_valid_i,
  input slot_ref_t lanes_opbuf_result_ready_i,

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
  output beat_data_t [NumPorts-1:0] opbuf_wb_rd_data_o,

  // fill handshake, flush of a command's slots
  output logic     [NumPorts-1:0] opbuf_fetch_fill_ready_o,
  input  logic                   seq_opbuf_flush_valid_i,
  input  cmd_idx_t               seq_opbuf_flush_cmd_i
);

  localparam int unsigned NumSubBanks = 4;
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank);
  localparam int unsigned RowW = BankSlotW + 1;

  // sub-bank accesses and slot table events
  logic             [NumPorts-1:0][NumSubBanks-1:0]                ram_req;
  logic             [NumPorts-1:0][NumSubBanks-1:0]                ram_write;
  logic             [NumPorts-1:0][NumSubBanks-1:0][     RowW-1:0] ram_row;
  beat_data_t       [NumPorts-1:0][NumSubBanks-1:0]                ram_wdata;
  beat_data_t       [NumPorts-1:0][NumSubBanks-1:0]                ram_rdata;
  logic             [NumPorts-1:0]                                 fill_valid;
  logic             [NumPorts-1:0][  BankSlotW-1:0]                fill_slot;
  logic             [NumPorts-1:0]                                 fill_last;
  logic             [NumPorts-1:0][NumSubBanks-1:0]                access_valid;
  logic             [NumPorts-1:0][NumSubBanks-1:0]                access_write;
  logic             [NumPorts-1:0][NumSubBanks-1:0]                access_release;
  logic             [NumPorts-1:0][NumSubBanks-1:0][BankSlotW-1:0] access_slot;

  logic             [NumPorts-1:0]                                 lookup_valid;
  cmd_idx_t         [NumPorts-1:0]                                 lookup_cmd;
  operand_e         [NumPorts-1:0]                                 lookup_operand;
  round_t           [NumPorts-1:0]                                 lookup_round;
  slot_lookup_rsp_t [NumPorts-1:0]                                 lookup_rsp;

  mpim_opbuf_access_xbar #(
    .NumPorts(NumPorts),
    .SlotsPerBank(SlotsPerBank)
  ) u_access_xbar (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fill_valid_i(fetch_opbuf_fill_valid_i),
    .fill_i(fetch_opbuf_fill_i),
    .lane_rd_valid_i(lanes_opbuf_rd_valid_i),
    .lane_rd_i(lanes_opbuf_rd_i),
    .lane_rd_ready_o(opbuf_lanes_rd_ready_o),
    .lane_rd_valid_o(opbuf_lanes_rd_valid_o),
    .lane_rd_data_o(opbuf_lanes_rd_data_o),
    .lane_wr_valid_i(lanes_opbuf_wr_valid_i),
    .lane_wr_i(lanes_opbuf_wr_i),
    .lane_wr_ready_o(opbuf_lanes_wr_ready_o),
    .wb_rd_valid_i(wb_opbuf_rd_valid_i),
    .wb_rd_i(wb_opbuf_rd_i),
    .wb_rd_ready_o(opbuf_wb_rd_ready_o),
    .wb_rd_valid_o(opbuf_wb_rd_valid_o),
    .wb_rd_data_o(opbuf_wb_rd_data_o),
    .ram_req_o(ram_req),
    .ram_write_o(ram_write),
    .ram_row_o(ram_row),
    .ram_wdata_o(ram_wdata),
    .ram_rdata_i(ram_rdata),
    .fill_valid_o(fill_valid),
    .fill_slot_o(fill_slot),
    .fill_last_o(fill_last),
    .access_valid_o(access_valid),
    .access_write_o(access_write),
    .access_release_o(access_release),
    .access_slot_o(access_slot)
  );

  mpim_opbuf_lookup_xbar #(
    .NumPorts(NumPorts)
  ) u_lookup_xbar (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .lane_valid_i(lanes_opbuf_lookup_valid_i),
    .lane_i(lanes_opbuf_lookup_i),
    .lane_ready_o(opbuf_lanes_lookup_ready_o),
    .lane_rsp_valid_o(opbuf_lanes_lookup_rsp_valid_o),
    .lane_rsp_o(opbuf_lanes_lookup_rsp_o),
    .wb_valid_i(wb_opbuf_lookup_valid_i),
    .wb_i(wb_opbuf_lookup_i),
    .wb_ready_o(opbuf_wb_lookup_ready_o),
    .wb_rsp_valid_o(opbuf_wb_lookup_rsp_valid_o),
    .wb_rsp_o(opbuf_wb_lookup_rsp_o),
    .bank_valid_o(lookup_valid),
    .bank_cmd_o(lookup_cmd),
    .bank_operand_o(lookup_operand),
    .bank_round_o(lookup_round),
    .bank_rsp_i(lookup_rsp)
  );

  // banks
  for (genvar bank = 0; bank < NumPorts; bank++) begin : g_bank
    logic result_ready_valid;

    assign result_ready_valid = lanes_opbuf_result_ready_valid_i
                             && (lanes_opbuf_result_ready_i.bank == port_idx_t'(bank));

    mpim_opbuf_bank #(
      .NumPorts(NumPorts),
      .QueueDepth(QueueDepth),
      .SlotsPerBank(SlotsPerBank),
      .SlotReserve(SlotReserve)
    ) u_bank (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(fetch_opbuf_alloc_valid_i[bank]),
      .alloc_i(fetch_opbuf_alloc_i[bank]),
      .alloc_ready_o(opbuf_fetch_alloc_ready_o[bank]),
      .alloc_slot_o(opbuf_fetch_alloc_slot_o[bank]),
      .ram_req_i(ram_req[bank]),
      .ram_write_i(ram_write[bank]),
      .ram_row_i(ram_row[bank]),
      .ram_wdata_i(ram_wdata[bank]),
      .ram_rdata_o(ram_rdata[bank]),
      .fill_valid_i(fill_valid[bank]),
      .fill_slot_i(fill_slot[bank]),
      .fill_last_i(fill_last[bank]),
      .access_valid_i(access_valid[bank]),
      .access_write_i(access_write[bank]),
      .access_release_i(access_release[bank]),
      .access_slot_i(access_slot[bank]),
      .result_ready_valid_i(result_ready_valid),
      .result_ready_slot_i(lanes_opbuf_result_ready_i.slot[BankSlotW-1:0]),
      .lookup_valid_i(lookup_valid[bank]),
      .lookup_cmd_i(lookup_cmd[bank]),
      .lookup_operand_i(lookup_operand[bank]),
      .lookup_round_i(lookup_round[bank]),
      .lookup_rsp_o(lookup_rsp[bank])
    );
  end

  assign opbuf_fetch_fill_ready_o = '1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flush;
  assign unused_flush = seq_opbuf_flush_valid_i ^ (^seq_opbuf_flush_cmd_i);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
