module mpim_opbuf_checker
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices
) (
  input logic clk_i,
  input logic rst_ni,

  input logic       [NumPorts-1:0] fetch_opbuf_fill_valid_i,
  input slot_fill_t [NumPorts-1:0] fetch_opbuf_fill_i,

  input logic         [1:0] lanes_opbuf_lookup_valid_i,
  input slot_lookup_t [1:0] lanes_opbuf_lookup_i,
  input logic         [1:0] opbuf_lanes_lookup_ready_o,
  input logic         [1:0] opbuf_lanes_lookup_rsp_valid_o,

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

  // read data returns this many cycles after the grant
  localparam int unsigned BufReadLatency = 3;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // grants per sub-bank and lookups per bank
  logic [NumPorts-1:0][NumSubBanks-1:0][7:0] access_grants;
  logic [NumPorts-1:0][7:0] lookup_grants;

  always_comb begin
    access_grants = '0;
    lookup_grants = '0;
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
        if (fetch_opbuf_fill_valid_i[bank] && (fetch_opbuf_fill_i[bank].beat[1:0] == 2'(sub))) begin
          access_grants[bank][sub] += 1'b1;
        end
        for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
          if (opbuf_lanes_wr_ready_o[writer] && (lanes_opbuf_wr_i[writer].bank == port_idx_t'(bank))
              && (lanes_opbuf_wr_i[writer].beat[1:0] == 2'(sub))) begin
            access_grants[bank][sub] += 1'b1;
          end
        end
        for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
          if (opbuf_lanes_rd_ready_o[reader] && (lanes_opbuf_rd_i[reader].bank == port_idx_t'(bank))
              && (lanes_opbuf_rd_i[reader].beat[1:0] == 2'(sub))) begin
            access_grants[bank][sub] += 1'b1;
          end
        end
        for (int unsigned reader = 0; reader < NumPorts; reader++) begin
          if (opbuf_wb_rd_ready_o[reader] && (wb_opbuf_rd_i[reader].bank == port_idx_t'(bank))
              && (wb_opbuf_rd_i[reader].beat[1:0] == 2'(sub))) begin
            access_grants[bank][sub] += 1'b1;
          end
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (opbuf_lanes_lookup_ready_o[lane] && (lanes_opbuf_lookup_i[lane].bank == port_idx_t'(bank))) begin
          lookup_grants[bank] += 1'b1;
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (opbuf_wb_lookup_ready_o[port] && (wb_opbuf_lookup_i[port].bank == port_idx_t'(bank))) begin
          lookup_grants[bank] += 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumPorts; bank++) begin : g_bank
    for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub
      assert property (access_grants[bank][sub] <= 8'd1)
      else
        $error("bank %0d sub-bank %0d granted %0d accesses", bank, sub, access_grants[bank][sub]);
    end

    assert property (lookup_grants[bank] <= 8'd1)
    else $error("bank %0d granted %0d lookups", bank, lookup_grants[bank]);
  end

  // readies are grants, answers come at fixed latencies
  for (genvar reader = 0; reader < NumLaneReads; reader++) begin : g_lane_read
    assert property (opbuf_lanes_rd_ready_o[reader] |-> lanes_opbuf_rd_valid_i[reader])
    else $error("lane read %0d granted without a request", reader);
    assert property (opbuf_lanes_rd_ready_o[reader] |-> ##BufReadLatency opbuf_lanes_rd_valid_o[reader])
    else $error("lane read %0d data missing", reader);
    assert property (opbuf_lanes_rd_valid_o[reader] |-> $past(
        opbuf_lanes_rd_ready_o[reader], BufReadLatency
    ))
    else $error("lane read %0d data without a grant", reader);
  end

  for (genvar writer = 0; writer < NumLaneSlices; writer++) begin : g_lane_write
    assert property (opbuf_lanes_wr_ready_o[writer] |-> lanes_opbuf_wr_valid_i[writer])
    else $error("lane write %0d granted without a request", writer);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_lookup
    assert property (opbuf_lanes_lookup_ready_o[lane] |-> lanes_opbuf_lookup_valid_i[lane])
    else $error("lane lookup %0d granted without a request", lane);
    assert property (opbuf_lanes_lookup_ready_o[lane] |-> ##LookupLatency opbuf_lanes_lookup_rsp_valid_o[lane])
    else $error("lane lookup %0d answer missing", lane);
    assert property (opbuf_lanes_lookup_rsp_valid_o[lane] |-> $past(
        opbuf_lanes_lookup_ready_o[lane], LookupLatency
    ))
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
    assert property (opbuf_wb_lookup_ready_o[port] |-> ##LookupLatency opbuf_wb_lookup_rsp_valid_o[port])
    else $error("writeback lookup %0d answer missing", port);
    assert property (opbuf_wb_lookup_rsp_valid_o[port] |-> $past(
        opbuf_wb_lookup_ready_o[port], LookupLatency
    ))
    else $error("writeback lookup %0d answer without a grant", port);
  end

endmodule

bind mpim_opbuf mpim_opbuf_checker #(.NumPorts(NumPorts)) u_checker (.*);
