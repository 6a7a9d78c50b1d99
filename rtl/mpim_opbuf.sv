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

  // links to an older command's result, answered two cycles after the request
  input  logic       [  NumPorts-1:0] fetch_opbuf_link_valid_i,
  input  slot_link_t [  NumPorts-1:0] fetch_opbuf_link_i,
  output logic       [  NumPorts-1:0] opbuf_fetch_link_done_o,
  output logic       [  NumPorts-1:0] opbuf_fetch_link_ok_o,
  input  logic       [QueueDepth-1:0] seq_data_complete_i,

  // lane lookups (a and b), reads (a and b per slice), result writes
  input  logic             [1:0] lanes_opbuf_lookup_valid_i,
  input  slot_lookup_t     [1:0] lanes_opbuf_lookup_i,
  output logic             [1:0] opbuf_lanes_lookup_ready_o,
  output logic             [1:0] opbuf_lanes_lookup_rsp_valid_o,
  output slot_lookup_rsp_t [1:0] opbuf_lanes_lookup_rsp_o,

  // lane reads and result writes are never refused, read data follows LaneReadLatency later
  input  logic       [2*NumLaneSlices-1:0] lanes_opbuf_rd_valid_i,
  input  buf_rreq_t  [2*NumLaneSlices-1:0] lanes_opbuf_rd_i,
  input  lane_read_key_t [2*NumLaneSlices-1:0] lanes_opbuf_rd_key_i,
  output logic       [2*NumLaneSlices-1:0] opbuf_lanes_rd_valid_o,
  output beat_data_t [2*NumLaneSlices-1:0] opbuf_lanes_rd_data_o,

  input logic      [NumLaneSlices-1:0] lanes_opbuf_wr_valid_i,
  input buf_wreq_t [NumLaneSlices-1:0] lanes_opbuf_wr_i,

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
  input  logic                    seq_opbuf_flush_valid_i,
  input  cmd_idx_t                seq_opbuf_flush_cmd_i
);

  localparam int unsigned NumLaneReads = 2 * NumLaneSlices;
  localparam int unsigned NumReaders = NumLaneReads + NumPorts;
  localparam int unsigned NumSubBanks = 4;
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank);
  localparam int unsigned BankW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // lane requests, decoded per bank on their way in
  logic [NumPorts-1:0][NumLaneReads-1:0] lane_rd_hit_q;
  logic [NumLaneReads-1:0] lane_rd_valid_q;
  buf_rreq_t [NumLaneReads-1:0] lane_rd_q;
  lane_read_key_t [NumLaneReads-1:0] lane_rd_key_q;
  slot_idx_t [NumLaneReads-1:0] lane_rd_slot;
  logic [NumLaneReads-1:0] lane_rd_release;
  logic [NumPorts-1:0][NumLaneSlices-1:0] lane_wr_hit_q;
  slot_idx_t [NumLaneSlices-1:0] lane_wr_slot_q;
  beat_data_t [NumLaneSlices-1:0] writer_data_q;
  beat_data_t [NumLaneSlices-1:0] writer_data_ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rd_hit_q <= '0;
      lane_rd_valid_q <= '0;
      lane_wr_hit_q <= '0;
    end else begin
      lane_rd_valid_q <= lanes_opbuf_rd_valid_i;
      for (int unsigned bank = 0; bank < NumPorts; bank++) begin
        for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
          lane_rd_hit_q[bank][reader] <= lanes_opbuf_rd_valid_i[reader]
                                      && (lanes_opbuf_rd_i[reader].bank == port_idx_t'(bank));
        end
        for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
          lane_wr_hit_q[bank][writer] <= lanes_opbuf_wr_valid_i[writer]
                                      && (lanes_opbuf_wr_i[writer].bank == port_idx_t'(bank));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
      if (lanes_opbuf_rd_valid_i[reader]) begin
        lane_rd_q[reader] <= lanes_opbuf_rd_i[reader];
        lane_rd_key_q[reader] <= lanes_opbuf_rd_key_i[reader];
      end
    end
    for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
      if (lanes_opbuf_wr_valid_i[writer]) begin
        lane_wr_slot_q[writer] <= lanes_opbuf_wr_i[writer].slot;
        writer_data_q[writer]  <= lanes_opbuf_wr_i[writer].data;
      end
      writer_data_ram_q[writer] <= writer_data_q[writer];
    end
  end

  always_comb begin
    for (int unsigned reader = 0; reader < NumLaneReads; reader++) begin
      lane_rd_slot[reader] = lane_rd_q[reader].slot;
      lane_rd_release[reader] = lane_rd_q[reader].release_use;
    end
  end

  // writeback requests and readies, a request names one bank
  logic [NumPorts-1:0][NumPorts-1:0] wb_rd_req;
  logic [NumPorts-1:0][NumPorts-1:0] wb_rd_grant;
  logic [NumPorts-1:0][NumPorts-1:0] wb_lookup_req;
  logic [NumPorts-1:0][NumPorts-1:0] wb_lookup_grant;

  always_comb begin
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        wb_rd_req[bank][port] = wb_opbuf_rd_valid_i[port]
                             && (wb_opbuf_rd_i[port].bank == port_idx_t'(bank));
        wb_lookup_req[bank][port] = wb_opbuf_lookup_valid_i[port]
                                 && (wb_opbuf_lookup_i[port].bank == port_idx_t'(bank));
      end
    end
  end

  always_comb begin
    opbuf_wb_rd_ready_o = '0;
    opbuf_wb_lookup_ready_o = '0;
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      opbuf_wb_rd_ready_o |= wb_rd_grant[bank];
      opbuf_wb_lookup_ready_o |= wb_lookup_grant[bank];
    end
  end

  // Each bank has a lookup port per lane requester, so lane lookups are
  // never refused and their keys are registered before the map read.
  logic         [1:0] lane_lookup_valid_q;
  slot_lookup_t [1:0] lane_lookup_q;

  assign opbuf_lanes_lookup_ready_o = '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_lookup_valid_q <= '0;
    end else begin
      lane_lookup_valid_q <= lanes_opbuf_lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (lanes_opbuf_lookup_valid_i[lane]) begin
        lane_lookup_q[lane] <= lanes_opbuf_lookup_i[lane];
      end
    end
  end

  // banks
  beat_data_t       [NumPorts-1:0][NumSubBanks-1:0] bank_lane_data;
  beat_data_t       [NumPorts-1:0]                   bank_wb_data;
  slot_lookup_rsp_t [NumPorts-1:0][             1:0] bank_lane_lookup_rsp;
  slot_lookup_rsp_t [NumPorts-1:0]                   bank_wb_lookup_rsp;

  for (genvar bank = 0; bank < NumPorts; bank++) begin : g_bank
    logic result_ready_valid;
    logic [1:0] lane_lookup_valid;

    assign result_ready_valid = lanes_opbuf_result_ready_valid_i
                             && (lanes_opbuf_result_ready_i.bank == port_idx_t'(bank));

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane_lookup
      assign lane_lookup_valid[lane] = lane_lookup_valid_q[lane]
                                    && (lane_lookup_q[lane].bank == port_idx_t'(bank));
    end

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
      .fill_valid_i(fetch_opbuf_fill_valid_i[bank]),
      .fill_i(fetch_opbuf_fill_i[bank]),
      .fill_ready_o(opbuf_fetch_fill_ready_o[bank]),
      .link_valid_i(fetch_opbuf_link_valid_i[bank]),
      .link_i(fetch_opbuf_link_i[bank]),
      .link_done_o(opbuf_fetch_link_done_o[bank]),
      .link_ok_o(opbuf_fetch_link_ok_o[bank]),
      .data_complete_i(seq_data_complete_i),
      .flush_valid_i(seq_opbuf_flush_valid_i),
      .flush_cmd_i(seq_opbuf_flush_cmd_i),
      .lane_rd_hit_i(lane_rd_hit_q[bank]),
      .lane_rd_slot_i(lane_rd_slot),
      .lane_rd_release_i(lane_rd_release),
      .lane_rd_key_i(lane_rd_key_q),
      .lane_wr_hit_i(lane_wr_hit_q[bank]),
      .lane_wr_slot_i(lane_wr_slot_q),
      .lane_wr_data_i(writer_data_ram_q),
      .result_ready_valid_i(result_ready_valid),
      .result_ready_slot_i(lanes_opbuf_result_ready_i.slot[BankSlotW-1:0]),
      .wb_rd_req_i(wb_rd_req[bank]),
      .wb_rd_i(wb_opbuf_rd_i),
      .wb_rd_grant_o(wb_rd_grant[bank]),
      .lane_lookup_valid_i(lane_lookup_valid),
      .lane_lookup_i(lane_lookup_q),
      .lane_lookup_rsp_o(bank_lane_lookup_rsp[bank]),
      .wb_lookup_req_i(wb_lookup_req[bank]),
      .wb_lookup_i(wb_opbuf_lookup_i),
      .wb_lookup_grant_o(wb_lookup_grant[bank]),
      .wb_lookup_rsp_o(bank_wb_lookup_rsp[bank]),
      .lane_rd_data_o(bank_lane_data[bank]),
      .wb_rd_data_o(bank_wb_data[bank])
    );
  end

  // read return, bank index carried to the stage that selects the bank
  localparam int unsigned BankDataLatency = 3;

  if (BufReadLatency != BankDataLatency + 1) begin : g_latency_check
    $error("BufReadLatency must be %0d, a bank output and one bank select", BankDataLatency + 1);
  end

  if (LaneReadLatency != BufReadLatency + 1) begin : g_lane_latency_check
    $error("LaneReadLatency must be %0d, the request register and a buffer read",
           BufReadLatency + 1);
  end

  // lane reader k reads beat k, a b reader from a slot whose beats are turned by two sub-banks
  function automatic int unsigned lane_sub(int unsigned reader);
    return (reader + ((reader >= NumLaneSlices) ? 2 : 0)) % NumSubBanks;
  endfunction

  logic [NumReaders-1:0] reader_grant;
  buf_rreq_t [NumReaders-1:0] reader_req;
  logic [BufReadLatency:1][NumReaders-1:0] return_valid_q;
  logic [BankDataLatency:1][NumReaders-1:0][BankW-1:0] return_bank_q;
  beat_data_t [NumReaders-1:0] return_data_q;

  assign reader_grant = {opbuf_wb_rd_ready_o, lane_rd_valid_q};
  assign reader_req   = {wb_opbuf_rd_i, lane_rd_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= {return_valid_q[BufReadLatency-1:1], reader_grant};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < NumReaders; reader++) begin
      if (reader_grant[reader]) begin
        return_bank_q[1][reader] <= reader_req[reader].bank[BankW-1:0];
      end
      for (int unsigned stage = 2; stage <= BankDataLatency; stage++) begin
        if (return_valid_q[stage-1][reader]) begin
          return_bank_q[stage][reader] <= return_bank_q[stage-1][reader];
        end
      end
      if (return_valid_q[BankDataLatency][reader]) begin
        if (reader < NumLaneReads) begin
          return_data_q[reader] <=
              bank_lane_data[return_bank_q[BankDataLatency][reader]][lane_sub(reader)];
        end else begin
          return_data_q[reader] <= bank_wb_data[return_bank_q[BankDataLatency][reader]];
        end
      end
    end
  end

  assign opbuf_lanes_rd_valid_o = return_valid_q[BufReadLatency][NumLaneReads-1:0];
  assign opbuf_lanes_rd_data_o = return_data_q[NumLaneReads-1:0];
  assign opbuf_wb_rd_valid_o = return_valid_q[BufReadLatency][NumReaders-1:NumLaneReads];
  assign opbuf_wb_rd_data_o = return_data_q[NumReaders-1:NumLaneReads];

  // lookup answers
  logic [1:0] lane_rsp_valid_q;
  logic [1:0][BankW-1:0] lane_rsp_bank_q;
  logic [NumPorts-1:0] wb_rsp_valid_s1_q;
  logic [NumPorts-1:0] wb_rsp_valid_q;
  logic [NumPorts-1:0][BankW-1:0] wb_rsp_bank_s1_q;
  logic [NumPorts-1:0][BankW-1:0] wb_rsp_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rsp_valid_q <= '0;
      wb_rsp_valid_s1_q <= '0;
      wb_rsp_valid_q <= '0;
    end else begin
      lane_rsp_valid_q <= lane_lookup_valid_q;
      wb_rsp_valid_s1_q <= opbuf_wb_lookup_ready_o;
      wb_rsp_valid_q <= wb_rsp_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (lane_lookup_valid_q[lane]) begin
        lane_rsp_bank_q[lane] <= lane_lookup_q[lane].bank[BankW-1:0];
      end
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (opbuf_wb_lookup_ready_o[port]) begin
        wb_rsp_bank_s1_q[port] <= wb_opbuf_lookup_i[port].bank[BankW-1:0];
      end
      if (wb_rsp_valid_s1_q[port]) begin
        wb_rsp_bank_q[port] <= wb_rsp_bank_s1_q[port];
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      opbuf_lanes_lookup_rsp_o[lane] = bank_lane_lookup_rsp[lane_rsp_bank_q[lane]][lane];
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      opbuf_wb_lookup_rsp_o[port] = bank_wb_lookup_rsp[wb_rsp_bank_q[port]];
    end
  end

  assign opbuf_lanes_lookup_rsp_valid_o = lane_rsp_valid_q;
  assign opbuf_wb_lookup_rsp_valid_o = wb_rsp_valid_q;

  // bank fields above the bank count never match
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  always_comb begin
    unused_fields = (^lanes_opbuf_result_ready_i.slot) ^ (^lanes_opbuf_result_ready_i.read_slot)
                  ^ lanes_opbuf_result_ready_i.read_shift;
    for (int unsigned reader = 0; reader < NumReaders; reader++) begin
      unused_fields ^= ^reader_req[reader];
    end
    for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
      unused_fields ^= (^lanes_opbuf_wr_i[writer].beat) ^ (^lanes_opbuf_wr_i[writer].bank);
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      unused_fields ^= ^lane_lookup_q[lane].bank;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      unused_fields ^= ^wb_opbuf_lookup_i[port].bank;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
