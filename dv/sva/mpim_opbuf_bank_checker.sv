module mpim_opbuf_bank_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices,
  localparam int unsigned NumSubBanks = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input logic      [ NumLaneReads-1:0] lane_rd_hit_i,
  input slot_idx_t [ NumLaneReads-1:0] lane_rd_slot_i,
  input lane_read_key_t [NumLaneReads-1:0] lane_rd_key_i,
  input logic      [NumLaneSlices-1:0] lane_wr_hit_i,
  input slot_idx_t [NumLaneSlices-1:0] lane_wr_slot_i,
  input logic      [  NumSubBanks-1:0] lane_req,
  input logic                          fill_ok,
  input logic                          fill_claim,
  input logic      [  NumSubBanks-1:0] fill_sub,
  input logic                          fill_head_valid,
  input logic                          fill_head_kill,
  input logic                          wb_ok,
  input logic      [     NumPorts-1:0] wb_reserve_q,
  input logic      [  NumSubBanks-1:0] wb_own_q,
  input logic      [     NumPorts-1:0] wb_rd_req_i,
  input logic      [ SlotsPerBank-1:0] shift,
  input logic      [     NumPorts-1:0] wb_rd_grant_o,
  input buf_rreq_t [     NumPorts-1:0] wb_rd_i,
  input logic      [     NumPorts-1:0] lookup_reserve_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // the lanes' issue stage keeps their requests apart, so a sub-bank and an output register see
  // at most one of them
  logic [NumSubBanks-1:0][4:0] sub_lane_requests;
  logic [NumSubBanks-1:0][4:0] sub_lane_outputs;
  logic [NumSubBanks-1:0][4:0] sub_accesses;

  always_comb begin
    for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
      sub_lane_requests[sub] = '0;
      sub_lane_outputs[sub] = '0;
      for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
        if (lane_rd_hit_i[reader]
            && ((reader + (((reader >= NumLaneSlices) && lane_rd_key_i[reader].shift) ? 2 : 0))
                % NumSubBanks == sub)) begin
          sub_lane_requests[sub] += 1'b1;
        end
        if (lane_rd_hit_i[reader]
            && ((reader + ((reader >= NumLaneSlices) ? 2 : 0)) % NumSubBanks == sub)) begin
          sub_lane_outputs[sub] += 1'b1;
        end
      end
      for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
        if (lane_wr_hit_i[writer] && (writer % NumSubBanks == sub)) begin
          sub_lane_requests[sub] += 1'b1;
        end
      end
      sub_accesses[sub] = sub_lane_requests[sub] + 5'(fill_ok && fill_sub[sub])
                        + 5'(wb_ok && wb_own_q[sub]);
    end
  end

  for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub
    assert property (sub_lane_requests[sub] <= 5'd1)
    else $error("sub-bank %0d named by %0d lane requests", sub, sub_lane_requests[sub]);

    assert property (sub_lane_outputs[sub] <= 5'd1)
    else $error("output register %0d named by %0d lane reads", sub, sub_lane_outputs[sub]);

    assert property (sub_accesses[sub] <= 5'd1)
    else $error("sub-bank %0d granted %0d accesses", sub, sub_accesses[sub]);
  end

  // An a read and every other access name a slot without the b mapping. A b read names the
  // mapping of its slot, which is without it for a linked source b.
  for (genvar reader = 0; reader < NumLaneReads; reader++) begin : g_lane_read
    assert property (lane_rd_hit_i[reader]
                     |-> shift[lane_rd_slot_i[reader][BankSlotW-1:0]]
                         == ((reader >= NumLaneSlices) && lane_rd_key_i[reader].shift))
    else $error("lane read %0d names a slot of the other beat mapping", reader);
  end

  for (genvar writer = 0; writer < NumLaneSlices; writer++) begin : g_lane_write
    assert property (lane_wr_hit_i[writer] |-> !shift[lane_wr_slot_i[writer][BankSlotW-1:0]])
    else $error("result write %0d names a slot allocated for operand b", writer);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_wb_read
    assert property (wb_rd_grant_o[port] |-> !shift[wb_rd_i[port].slot[BankSlotW-1:0]])
    else $error("writeback read %0d names a slot allocated for operand b", port);
  end

  // lanes, then fills, then the reserved writeback read
  assert property (fill_head_valid && !fill_head_kill && ((fill_sub & lane_req) == '0) |-> fill_ok)
  else $error("fill refused a sub-bank that no lane access takes");

  assert property (fill_ok |-> (fill_sub & lane_req) == '0)
  else $error("fill took a sub-bank of a lane access");

  assert property ($onehot0(wb_own_q))
  else $error("writeback reserved more than one sub-bank");

  assert property ((wb_own_q != '0) |-> (wb_reserve_q != '0))
  else $error("writeback sub-bank reserved without a requester");

  for (genvar port = 0; port < NumPorts; port++) begin : g_wb_grant
    logic [NumSubBanks-1:0] port_sub;
    logic taken;

    assign port_sub = NumSubBanks'(1) << wb_rd_i[port].beat[1:0];
    assign taken = ((port_sub & (lane_req | (fill_claim ? fill_sub : '0))) != '0);

    assert property (wb_rd_grant_o[port]
                     |-> wb_rd_req_i[port] && wb_reserve_q[port] && (port_sub == wb_own_q)
                         && !taken)
    else $error("writeback read %0d granted off its reservation", port);

    assert property (wb_rd_req_i[port] && wb_reserve_q[port] && (port_sub == wb_own_q) && !taken
                     |-> wb_rd_grant_o[port])
    else $error("writeback read %0d refused on its free reserved sub-bank", port);
  end

  assert property (wb_ok |-> $onehot(wb_rd_grant_o))
  else $error("writeback access without exactly one grant");

  assert property (fill_head_valid && fill_head_kill |-> !fill_ok)
  else $error("flushed fill written");

  assert property ($onehot0(wb_reserve_q) && $onehot0(lookup_reserve_q))
  else $error("more than one writeback requester reserved");

endmodule

bind mpim_opbuf_bank mpim_opbuf_bank_checker #(
  .NumPorts(NumPorts),
  .SlotsPerBank(SlotsPerBank)
) u_checker (.*);
