module mpim_opbuf_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices
) (
  input logic clk_i,
  input logic rst_ni,

  input logic       [NumPorts-1:0] fetch_opbuf_fill_valid_i,
  input slot_fill_t [NumPorts-1:0] fetch_opbuf_fill_i,
  input logic       [NumPorts-1:0] opbuf_fetch_fill_ready_o,

  input logic [1:0] lanes_opbuf_lookup_valid_i,
  input logic [1:0] opbuf_lanes_lookup_ready_o,
  input logic [1:0] opbuf_lanes_lookup_rsp_valid_o,

  input logic      [ NumLaneReads-1:0] lanes_opbuf_rd_valid_i,
  input buf_rreq_t [ NumLaneReads-1:0] lanes_opbuf_rd_i,
  input logic      [ NumLaneReads-1:0] opbuf_lanes_rd_ready_o,
  input logic      [ NumLaneReads-1:0] opbuf_lanes_rd_valid_o,
  input logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_i,
  input buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_i,
  input logic      [NumLaneSlices-1:0] opbuf_lanes_wr_ready_o,

  input logic         [NumPorts-1:0] wb_opbuf_lookup_valid_i,
  input slot_lookup_t [NumPorts-1:0] wb_opbuf_lookup_i,
  input logic         [NumPorts-1:0] opbuf_wb_lookup_ready_o,
  input logic         [NumPorts-1:0] opbuf_wb_lookup_rsp_valid_o,
  input logic         [NumPorts-1:0] wb_opbuf_rd_valid_i,
  input buf_rreq_t    [NumPorts-1:0] wb_opbuf_rd_i,
  input logic         [NumPorts-1:0] opbuf_wb_rd_ready_o,
  input logic         [NumPorts-1:0] opbuf_wb_rd_valid_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // grants per bank and kind: lane a, lane b, result write, writeback read, writeback lookup
  localparam int unsigned NumKinds = 5;

  logic [NumPorts-1:0][NumKinds-1:0][7:0] kind_grants;

  always_comb begin
    kind_grants = '0;
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
        if (opbuf_lanes_rd_ready_o[reader] && (lanes_opbuf_rd_i[reader].bank == port_idx_t'(bank)))
        begin
          kind_grants[bank][reader/NumLaneSlices] += 1'b1;
        end
      end
      for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
        if (opbuf_lanes_wr_ready_o[writer] && (lanes_opbuf_wr_i[writer].bank == port_idx_t'(bank)))
        begin
          kind_grants[bank][2] += 1'b1;
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (opbuf_wb_rd_ready_o[port] && (wb_opbuf_rd_i[port].bank == port_idx_t'(bank))) begin
          kind_grants[bank][3] += 1'b1;
        end
        if (opbuf_wb_lookup_ready_o[port] && (wb_opbuf_lookup_i[port].bank == port_idx_t'(bank)))
        begin
          kind_grants[bank][4] += 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumPorts; bank++) begin : g_bank
    for (genvar kind = 0; kind < NumKinds; kind++) begin : g_kind
      assert property (kind_grants[bank][kind] <= 8'd1)
      else $error("bank %0d port kind %0d granted %0d requests", bank, kind, kind_grants[bank][kind]);
    end

    // fill handshake, a beat once offered stays until taken
    assert property (fetch_opbuf_fill_valid_i[bank] && !opbuf_fetch_fill_ready_o[bank]
                     |=> fetch_opbuf_fill_valid_i[bank])
    else $error("bank %0d fill withdrawn before it was taken", bank);

    assert property (fetch_opbuf_fill_valid_i[bank] && !opbuf_fetch_fill_ready_o[bank]
                     |=> $stable(fetch_opbuf_fill_i[bank]))
    else $error("bank %0d fill changed before it was taken", bank);
  end

  // readies are grants, answers come at fixed latencies
  for (genvar reader = 0; reader < NumLaneReads; reader++) begin : g_lane_read
    assert property (opbuf_lanes_rd_ready_o[reader] |-> lanes_opbuf_rd_valid_i[reader])
    else $error("lane read %0d granted without a request", reader);
    assert property (opbuf_lanes_rd_ready_o[reader]
                     |-> ##BufReadLatency opbuf_lanes_rd_valid_o[reader])
    else $error("lane read %0d data missing", reader);
    assert property (opbuf_lanes_rd_valid_o[reader]
                     |-> $past(opbuf_lanes_rd_ready_o[reader], BufReadLatency))
    else $error("lane read %0d data without a grant", reader);
  end

  for (genvar writer = 0; writer < NumLaneSlices; writer++) begin : g_lane_write
    assert property (opbuf_lanes_wr_ready_o[writer] |-> lanes_opbuf_wr_valid_i[writer])
    else $error("lane write %0d granted without a request", writer);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_lookup
    assert property (lanes_opbuf_lookup_valid_i[lane] |-> opbuf_lanes_lookup_ready_o[lane])
    else $error("lane lookup %0d refused", lane);
    assert property (lanes_opbuf_lookup_valid_i[lane]
                     |-> ##LookupLatency opbuf_lanes_lookup_rsp_valid_o[lane])
    else $error("lane lookup %0d answer missing", lane);
    assert property (opbuf_lanes_lookup_rsp_valid_o[lane]
                     |-> $past(lanes_opbuf_lookup_valid_i[lane], LookupLatency))
    else $error("lane lookup %0d answer without a grant", lane);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assert property (opbuf_wb_rd_ready_o[port] |-> wb_opbuf_rd_valid_i[port])
    else $error("writeback read %0d granted without a request", port);
    assert property (opbuf_wb_rd_ready_o[port] |-> ##BufReadLatency opbuf_wb_rd_valid_o[port])
    else $error("writeback read %0d data missing", port);
    assert property (opbuf_wb_rd_valid_o[port] |-> $past(opbuf_wb_rd_ready_o[port], BufReadLatency))
    else $error("writeback read %0d data without a grant", port);
    assert property (opbuf_wb_lookup_ready_o[port] |-> wb_opbuf_lookup_valid_i[port])
    else $error("writeback lookup %0d granted without a request", port);
    assert property (opbuf_wb_lookup_ready_o[port]
                     |-> ##LookupLatency opbuf_wb_lookup_rsp_valid_o[port])
    else $error("writeback lookup %0d answer missing", port);
    assert property (opbuf_wb_lookup_rsp_valid_o[port]
                     |-> $past(opbuf_wb_lookup_ready_o[port], LookupLatency))
    else $error("writeback lookup %0d answer without a grant", port);
  end

endmodule

bind mpim_opbuf mpim_opbuf_checker #(.NumPorts(NumPorts)) u_checker (.*);
