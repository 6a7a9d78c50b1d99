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
  input logic      [ NumLaneReads-1:0] opbuf_lanes_rd_valid_o,
  input logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_i,
  input buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_i,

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

  // grants per bank and kind: writeback read, writeback lookup
  localparam int unsigned NumKinds = 2;

  logic [NumPorts-1:0][NumKinds-1:0][7:0] kind_grants;

  always_comb begin
    kind_grants = '0;
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (opbuf_wb_rd_ready_o[port] && (wb_opbuf_rd_i[port].bank == port_idx_t'(bank))) begin
          kind_grants[bank][0] += 1'b1;
        end
        if (opbuf_wb_lookup_ready_o[port] && (wb_opbuf_lookup_i[port].bank == port_idx_t'(bank)))
        begin
          kind_grants[bank][1] += 1'b1;
        end
      end
    end
  end

  // answers to reads made before a reset are not expected after it
  logic [7:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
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

  // lane reads are never refused and answer at a fixed latency, writes name a beat of their own
  for (genvar reader = 0; reader < NumLaneReads; reader++) begin : g_lane_read
    assert property (since_reset_q >= 8'(LaneReadLatency)
                     |-> opbuf_lanes_rd_valid_o[reader]
                         == $past(lanes_opbuf_rd_valid_i[reader], LaneReadLatency))
    else $error("lane read %0d data not at the lane read latency", reader);
    assert property (lanes_opbuf_rd_valid_i[reader]
                     |-> lanes_opbuf_rd_i[reader].beat == beat_idx_t'(reader % NumLaneSlices))
    else $error("lane read %0d names a beat of another slice", reader);
  end

  for (genvar writer = 0; writer < NumLaneSlices; writer++) begin : g_lane_write
    assert property (lanes_opbuf_wr_valid_i[writer]
                     |-> lanes_opbuf_wr_i[writer].beat == beat_idx_t'(writer))
    else $error("lane write %0d names a beat of another slice", writer);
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
