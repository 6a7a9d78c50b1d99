module mpim_opbuf_bank
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned QueueDepth = DefQueueDepth,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  parameter int unsigned SlotReserve = DefSlotReserve,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned RowW = BankSlotW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic        alloc_valid_i,
  input  slot_alloc_t alloc_i,
  output logic        alloc_ready_o,
  output slot_idx_t   alloc_slot_o,

  // sub-bank accesses, one cycle after their grant
  input  logic       [NumSubBanks-1:0]           ram_req_i,
  input  logic       [NumSubBanks-1:0]           ram_write_i,
  input  logic       [NumSubBanks-1:0][RowW-1:0] ram_row_i,
  input  beat_data_t [NumSubBanks-1:0]           ram_wdata_i,
  output beat_data_t [NumSubBanks-1:0]           ram_rdata_o,

  input logic                                  fill_valid_i,
  input logic [  BankSlotW-1:0]                fill_slot_i,
  input logic                                  fill_last_i,
  input logic [NumSubBanks-1:0]                access_valid_i,
  input logic [NumSubBanks-1:0]                access_write_i,
  input logic [NumSubBanks-1:0]                access_release_i,
  input logic [NumSubBanks-1:0][BankSlotW-1:0] access_slot_i,

  input logic                 result_ready_valid_i,
  input logic [BankSlotW-1:0] result_ready_slot_i,

  input  logic             lookup_valid_i,
  input  cmd_idx_t         lookup_cmd_i,
  input  operand_e         lookup_operand_i,
  input  round_t           lookup_round_i,
  output slot_lookup_rsp_t lookup_rsp_o
);

  logic [BankSlotW-1:0] alloc_slot;

  assign alloc_slot_o = slot_idx_t'(alloc_slot);

  // sub-banks
  for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub_bank
    mpim_ram_1rw #(
      .Depth(2 * SlotsPerBank),
      .Width(VaultDataW)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_i[sub]),
      .write_i(ram_write_i[sub]),
      .addr_i (ram_row_i[sub]),
      .wdata_i(ram_wdata_i[sub]),
      .rdata_o(ram_rdata_o[sub])
    );
  end

  mpim_opbuf_slot_table #(
    .NumPorts(NumPorts),
    .QueueDepth(QueueDepth),
    .SlotsPerBank(SlotsPerBank),
    .SlotReserve(SlotReserve)
  ) u_slot_table (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_i(alloc_i),
    .alloc_ready_o(alloc_ready_o),
    .alloc_slot_o(alloc_slot),
    .fill_valid_i(fill_valid_i),
    .fill_slot_i(fill_slot_i),
    .fill_last_i(fill_last_i),
    .access_valid_i(access_valid_i),
    .access_write_i(access_write_i),
    .access_release_i(access_release_i),
    .access_slot_i(access_slot_i),
    .result_ready_valid_i(result_ready_valid_i),
    .result_ready_slot_i(result_ready_slot_i),
    .lookup_valid_i(lookup_valid_i),
    .lookup_cmd_i(lookup_cmd_i),
    .lookup_operand_i(lookup_operand_i),
    .lookup_round_i(lookup_round_i),
    .lookup_rsp_o(lookup_rsp_o)
  );

endmodule
