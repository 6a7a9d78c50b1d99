module mpim_opbuf_bank_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned NumLanePorts = 3,
  localparam int unsigned PortWrite = 0,
  localparam int unsigned PortA = 1,
  localparam int unsigned PortB = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input logic      [ NumLanePorts-1:0]                  lane_ok,
  input logic      [ NumLanePorts-1:0][NumSubBanks-1:0] lane_sub,
  input logic      [ NumLanePorts-1:0][NumSubBanks-1:0] lane_wanted,
  input logic      [ NumLanePorts-1:0][NumLaneSlices-1:0] lane_pick,
  input logic                                           fill_ok,
  input logic                                           fill_valid,
  input logic      [  NumSubBanks-1:0]                  fill_sub,
  input logic                                           fill_head_valid,
  input logic                                           fill_head_kill,
  input logic                                           wb_ok,
  input logic      [  NumSubBanks-1:0]                  wb_sub,
  input logic      [  NumSubBanks-1:0]                  lane_taken,
  input logic      [     NumPorts-1:0]                  wb_reserve_q,
  input logic      [  NumSubBanks-1:0]                  wb_own_q,
  input logic      [     NumPorts-1:0]                  wb_rd_req_i,
  input logic      [ SlotsPerBank-1:0]                  shift,
  input logic      [ NumLaneReads-1:0]                  lane_rd_grant_o,
  input buf_rreq_t [ NumLaneReads-1:0]                  lane_rd_i,
  input logic      [NumLaneSlices-1:0]                  lane_wr_grant_o,
  input slot_idx_t [NumLaneSlices-1:0]                  lane_wr_slot_i,
  input logic      [     NumPorts-1:0]                  wb_rd_grant_o,
  input buf_rreq_t [     NumPorts-1:0]                  wb_rd_i,
  input logic      [     NumPorts-1:0]                  lookup_reserve_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // accesses per sub-bank
  logic [NumSubBanks-1:0][2:0] sub_accesses;

  always_comb begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      sub_accesses[sub] = 3'(fill_ok && fill_sub[sub]) + 3'(wb_ok && wb_sub[sub]);
      for (int unsigned port = 0; port < NumLanePorts; port++) begin
        sub_accesses[sub] += 3'(lane_ok[port] && lane_sub[port][sub]);
      end
    end
  end

  for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub
    assert property (sub_accesses[sub] <= 3'd1)
    else $error("sub-bank %0d granted %0d accesses", sub, sub_accesses[sub]);
  end

  for (genvar port = 0; port < NumLanePorts; port++) begin : g_lane_port
    assert property ($onehot0(lane_sub[port]))
    else $error("lane port %0d names more than one sub-bank", port);
  end

  // the port decides the beat mapping, so every access must name a slot of that mapping
  for (genvar reader = 0; reader < NumLaneReads; reader++) begin : g_lane_read
    assert property (lane_rd_grant_o[reader]
                     |-> shift[lane_rd_i[reader].slot[BankSlotW-1:0]] == (reader >= NumLaneSlices))
    else $error("lane read %0d names a slot of the other beat mapping", reader);
  end

  for (genvar writer = 0; writer < NumLaneSlices; writer++) begin : g_lane_write
    assert property (lane_wr_grant_o[writer] |-> !shift[lane_wr_slot_i[writer][BankSlotW-1:0]])
    else $error("result write %0d names a slot allocated for operand b", writer);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_wb_read
    assert property (wb_rd_grant_o[port] |-> !shift[wb_rd_i[port].slot[BankSlotW-1:0]])
    else $error("writeback read %0d names a slot allocated for operand b", port);
  end

  // a lane read never takes a sub-bank that a higher-priority lane request names
  assert property (lane_ok[PortA] |-> (lane_sub[PortA] & lane_wanted[PortWrite]) == '0)
  else $error("lane a read took a sub-bank wanted by a result write");

  assert property (lane_ok[PortB]
                   |-> (lane_sub[PortB] & (lane_wanted[PortWrite] | lane_wanted[PortA])) == '0)
  else $error("lane b read took a sub-bank wanted by a result write or an a read");

  for (genvar port = 0; port < NumLanePorts; port++) begin : g_lane_pick
    assert property ($onehot0(lane_pick[port]))
    else $error("lane port %0d picked more than one requester", port);
  end

  // the reserved writeback read, then lanes, then fills
  for (genvar port = 0; port < NumLanePorts; port++) begin : g_lane_wb
    assert property (lane_ok[port] |-> (lane_sub[port] & wb_own_q) == '0)
    else $error("lane port %0d took the sub-bank reserved for the writeback", port);
  end

  assert property (fill_valid && ((fill_sub & (lane_taken | wb_own_q)) == '0) |-> fill_ok)
  else $error("fill refused a free sub-bank");

  assert property (fill_ok |-> (fill_sub & wb_own_q) == '0)
  else $error("fill took the sub-bank reserved for the writeback");

  assert property ($onehot0(wb_own_q))
  else $error("writeback reserved more than one sub-bank");

  assert property ((wb_own_q != '0) |-> (wb_reserve_q != '0))
  else $error("writeback sub-bank reserved without a requester");

  // a grant names the request of its own cycle, on the reserved sub-bank
  for (genvar port = 0; port < NumPorts; port++) begin : g_wb_grant
    logic [NumSubBanks-1:0] port_sub;

    assign port_sub = NumSubBanks'(1) << wb_rd_i[port].beat[1:0];

    assert property (wb_rd_grant_o[port]
                     |-> wb_rd_req_i[port] && wb_reserve_q[port] && (port_sub == wb_own_q))
    else $error("writeback read %0d granted off its reservation", port);

    assert property (wb_rd_req_i[port] && wb_reserve_q[port] && (port_sub == wb_own_q)
                     |-> wb_rd_grant_o[port])
    else $error("writeback read %0d refused on its reserved sub-bank", port);
  end

  assert property (wb_ok |-> (wb_sub == wb_own_q) && (wb_rd_grant_o != '0))
  else $error("writeback access off the reserved sub-bank");

  assert property (fill_head_valid && fill_head_kill |-> !fill_ok)
  else $error("flushed fill written");

  assert property ($onehot0(wb_reserve_q) && $onehot0(lookup_reserve_q))
  else $error("more than one writeback requester reserved");

endmodule

bind mpim_opbuf_bank mpim_opbuf_bank_checker #(
  .NumPorts(NumPorts),
  .SlotsPerBank(SlotsPerBank)
) u_checker (.*);
