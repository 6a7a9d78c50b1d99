module mpim_opbuf_access_xbar
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned SlotsPerBank = DefSlotsPerBank,
  localparam int unsigned NumSubBanks = 4,
  localparam int unsigned BankSlotW = $clog2(SlotsPerBank),
  localparam int unsigned RowW = BankSlotW + 1,
  localparam int unsigned NumLaneReads = 2 * NumLaneSlices
) (
  input logic clk_i,
  input logic rst_ni,

  input logic       [NumPorts-1:0] fill_valid_i,
  input slot_fill_t [NumPorts-1:0] fill_i,

  input  logic       [NumLaneReads-1:0] lane_rd_valid_i,
  input  buf_rreq_t  [NumLaneReads-1:0] lane_rd_i,
  output logic       [NumLaneReads-1:0] lane_rd_ready_o,
  output logic       [NumLaneReads-1:0] lane_rd_valid_o,
  output beat_data_t [NumLaneReads-1:0] lane_rd_data_o,

  input  logic      [NumLaneSlices-1:0] lane_wr_valid_i,
  input  buf_wreq_t [NumLaneSlices-1:0] lane_wr_i,
  output logic      [NumLaneSlices-1:0] lane_wr_ready_o,

  input  logic       [NumPorts-1:0] wb_rd_valid_i,
  input  buf_rreq_t  [NumPorts-1:0] wb_rd_i,
  output logic       [NumPorts-1:0] wb_rd_ready_o,
  output logic       [NumPorts-1:0] wb_rd_valid_o,
  output beat_data_t [NumPorts-1:0] wb_rd_data_o,

  // sub-bank side, one cycle after the grant
  output logic       [NumPorts-1:0][NumSubBanks-1:0]           ram_req_o,
  output logic       [NumPorts-1:0][NumSubBanks-1:0]           ram_write_o,
  output logic       [NumPorts-1:0][NumSubBanks-1:0][RowW-1:0] ram_row_o,
  output beat_data_t [NumPorts-1:0][NumSubBanks-1:0]           ram_wdata_o,
  input  beat_data_t [NumPorts-1:0][NumSubBanks-1:0]           ram_rdata_i,

  output logic [NumPorts-1:0]                                 fill_valid_o,
  output logic [NumPorts-1:0][  BankSlotW-1:0]                fill_slot_o,
  output logic [NumPorts-1:0]                                 fill_last_o,
  output logic [NumPorts-1:0][NumSubBanks-1:0]                access_valid_o,
  output logic [NumPorts-1:0][NumSubBanks-1:0]                access_write_o,
  output logic [NumPorts-1:0][NumSubBanks-1:0]                access_release_o,
  output logic [NumPorts-1:0][NumSubBanks-1:0][BankSlotW-1:0] access_slot_o
);

  localparam int unsigned NumReaders = NumLaneReads + NumPorts;
  localparam int unsigned BankW = $clog2(NumPorts);
  localparam int unsigned SubBankW = $clog2(NumSubBanks);
  localparam int unsigned WriterIdxW = $clog2(NumLaneSlices);

  typedef logic [RowW-1:0] row_t;

  function automatic row_t row_of(slot_idx_t slot, beat_idx_t beat);
    return {slot[BankSlotW-1:0], beat[BeatIdxW-1]};
  endfunction

  // lane reads first, then writeback reads
  logic [NumReaders-1:0] reader_valid;
  buf_rreq_t [NumReaders-1:0] reader_req;
  logic [NumReaders-1:0] reader_ready;

  assign reader_valid = {wb_rd_valid_i, lane_rd_valid_i};
  assign reader_req = {wb_rd_i, lane_rd_i};
  assign lane_rd_ready_o = reader_ready[NumLaneReads-1:0];
  assign wb_rd_ready_o = reader_ready[NumReaders-1:NumLaneReads];

  // arbitration per sub-bank
  logic [NumPorts-1:0][NumSubBanks-1:0] fill_here;
  logic [NumPorts-1:0][NumSubBanks-1:0][NumLaneSlices-1:0] writer_grant;
  logic [NumPorts-1:0][NumSubBanks-1:0][NumReaders-1:0] reader_grant;
  logic [NumPorts-1:0][NumSubBanks-1:0] access_grant;
  logic [NumPorts-1:0][NumSubBanks-1:0] grant_write;
  logic [NumPorts-1:0][NumSubBanks-1:0] grant_release;
  row_t [NumPorts-1:0][NumSubBanks-1:0] grant_row;
  logic [NumPorts-1:0][NumSubBanks-1:0][WriterIdxW-1:0] grant_writer;

  for (genvar bank = 0; bank < NumPorts; bank++) begin : g_bank
    for (genvar sub = 0; sub < NumSubBanks; sub++) begin : g_sub
      logic [NumLaneSlices-1:0] writer_req;
      logic [NumLaneSlices-1:0] writer_arb_grant;
      logic [NumLaneReads-1:0] lane_req;
      logic [NumLaneReads-1:0] lane_arb_grant;
      logic [NumPorts-1:0] wb_req;
      logic [NumPorts-1:0] wb_arb_grant;
      logic writer_any;
      logic lane_any;
      logic wb_any;
      logic writer_win;
      logic lane_win;
      logic wb_win;

      assign fill_here[bank][sub] = fill_valid_i[bank]
                                 && (fill_i[bank].beat[SubBankW-1:0] == SubBankW'(sub));

      for (genvar writer = 0; writer < NumLaneSlices; writer++) begin : g_writer_req
        assign writer_req[writer] = lane_wr_valid_i[writer]
                                 && (lane_wr_i[writer].bank == port_idx_t'(bank))
                                 && (lane_wr_i[writer].beat[SubBankW-1:0] == SubBankW'(sub));
      end

      for (genvar reader = 0; reader < NumReaders; reader++) begin : g_reader_req
        logic hit;
        assign hit = reader_valid[reader]
                  && (reader_req[reader].bank == port_idx_t'(bank))
                  && (reader_req[reader].beat[SubBankW-1:0] == SubBankW'(sub));
        if (reader < NumLaneReads) begin : g_lane
          assign lane_req[reader] = hit;
        end else begin : g_wb
          assign wb_req[reader-NumLaneReads] = hit;
        end
      end

      assign writer_win = !fill_here[bank][sub] && writer_any;
      assign lane_win = !fill_here[bank][sub] && !writer_any && lane_any;
      assign wb_win = !fill_here[bank][sub] && !writer_any && !lane_any && wb_any;

      mpim_rr_arb #(
        .NumReq(NumLaneSlices)
      ) u_writer_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(writer_req),
        .advance_i(writer_win),
        .grant_o(writer_arb_grant),
        .grant_idx_o(grant_writer[bank][sub]),
        .grant_valid_o(writer_any)
      );

      mpim_rr_arb #(
        .NumReq(NumLaneReads)
      ) u_lane_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(lane_req),
        .advance_i(lane_win),
        .grant_o(lane_arb_grant),
        /* verilator lint_off PINCONNECTEMPTY */  // only the one-hot grant is used
        .grant_idx_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .grant_valid_o(lane_any)
      );

      mpim_rr_arb #(
        .NumReq(NumPorts)
      ) u_wb_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(wb_req),
        .advance_i(wb_win),
        .grant_o(wb_arb_grant),
        /* verilator lint_off PINCONNECTEMPTY */  // only the one-hot grant is used
        .grant_idx_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .grant_valid_o(wb_any)
      );

      assign writer_grant[bank][sub] = writer_win ? writer_arb_grant : '0;
      assign reader_grant[bank][sub] = {wb_win ? wb_arb_grant : '0, lane_win ? lane_arb_grant : '0};
      assign access_grant[bank][sub] = writer_win || lane_win || wb_win;
      assign grant_write[bank][sub] = writer_win;

      // one-hot and-or of the winner's row
      always_comb begin
        grant_row[bank][sub] = '0;
        grant_release[bank][sub] = 1'b0;
        for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
          if (writer_grant[bank][sub][writer]) begin
            grant_row[bank][sub] |= row_of(lane_wr_i[writer].slot, lane_wr_i[writer].beat);
          end
        end
        for (int unsigned reader = 0; reader < NumReaders; reader++) begin
          if (reader_grant[bank][sub][reader]) begin
            grant_row[bank][sub] |= row_of(reader_req[reader].slot, reader_req[reader].beat);
            grant_release[bank][sub] |= reader_req[reader].release_use;
          end
        end
      end
    end
  end

  // requester readies
  always_comb begin
    lane_wr_ready_o = '0;
    reader_ready = '0;
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
        lane_wr_ready_o |= writer_grant[bank][sub];
        reader_ready |= reader_grant[bank][sub];
      end
    end
  end

  // request stage
  logic [NumPorts-1:0] fill_valid_q;
  slot_fill_t [NumPorts-1:0] fill_q;
  beat_data_t [NumLaneSlices-1:0] writer_data_q;
  logic [NumPorts-1:0][NumSubBanks-1:0] access_valid_q;
  logic [NumPorts-1:0][NumSubBanks-1:0] access_write_q;
  logic [NumPorts-1:0][NumSubBanks-1:0] access_release_q;
  row_t [NumPorts-1:0][NumSubBanks-1:0] access_row_q;
  logic [NumPorts-1:0][NumSubBanks-1:0][WriterIdxW-1:0] access_writer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q   <= '0;
      access_valid_q <= '0;
    end else begin
      fill_valid_q   <= fill_valid_i;
      access_valid_q <= access_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      if (fill_valid_i[bank]) begin
        fill_q[bank] <= fill_i[bank];
      end
      for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
        if (access_grant[bank][sub]) begin
          access_write_q[bank][sub] <= grant_write[bank][sub];
          access_release_q[bank][sub] <= grant_release[bank][sub];
          access_row_q[bank][sub] <= grant_row[bank][sub];
          access_writer_q[bank][sub] <= grant_writer[bank][sub];
        end
      end
    end
    for (int unsigned writer = 0; writer < NumLaneSlices; writer++) begin
      if (lane_wr_ready_o[writer]) begin
        writer_data_q[writer] <= lane_wr_i[writer].data;
      end
    end
  end

  // sub-bank access, the fill owns its sub-bank
  always_comb begin
    for (int unsigned bank = 0; bank < NumPorts; bank++) begin
      fill_valid_o[bank] = fill_valid_q[bank];
      fill_slot_o[bank]  = fill_q[bank].slot[BankSlotW-1:0];
      fill_last_o[bank]  = fill_q[bank].last;
      for (int unsigned sub = 0; sub < NumSubBanks; sub++) begin
        logic fill_access;
        fill_access = fill_valid_q[bank] && (fill_q[bank].beat[SubBankW-1:0] == SubBankW'(sub));
        ram_req_o[bank][sub] = fill_access || access_valid_q[bank][sub];
        ram_write_o[bank][sub] = fill_access || access_write_q[bank][sub];
        ram_row_o[bank][sub] = fill_access ? row_of(fill_q[bank].slot, fill_q[bank].beat) :
            access_row_q[bank][sub];
        ram_wdata_o[bank][sub] = fill_access ? fill_q[bank].data
                                             : writer_data_q[access_writer_q[bank][sub]];
        access_valid_o[bank][sub] = access_valid_q[bank][sub];
        access_write_o[bank][sub] = access_write_q[bank][sub];
        access_release_o[bank][sub] = access_release_q[bank][sub];
        access_slot_o[bank][sub] = access_row_q[bank][sub][RowW-1:1];
      end
    end
  end

  // read return, sub-bank index carried alongside the ram access
  // The return mux sits in front of a register per requester rather than behind one per
  // sub-bank, which keeps 48 data registers instead of 128 at the default size.
  logic [NumReaders-1:0] return_valid_s1_q;
  logic [NumReaders-1:0] return_valid_s2_q;
  logic [NumReaders-1:0] return_valid_q;
  logic [NumReaders-1:0][BankW-1:0] return_bank_s1_q;
  logic [NumReaders-1:0][BankW-1:0] return_bank_s2_q;
  logic [NumReaders-1:0][SubBankW-1:0] return_sub_s1_q;
  logic [NumReaders-1:0][SubBankW-1:0] return_sub_s2_q;
  beat_data_t [NumReaders-1:0] return_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_s1_q <= '0;
      return_valid_s2_q <= '0;
      return_valid_q <= '0;
    end else begin
      return_valid_s1_q <= reader_ready;
      return_valid_s2_q <= return_valid_s1_q;
      return_valid_q <= return_valid_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned reader = 0; reader < NumReaders; reader++) begin
      if (reader_ready[reader]) begin
        return_bank_s1_q[reader] <= reader_req[reader].bank[BankW-1:0];
        return_sub_s1_q[reader]  <= reader_req[reader].beat[SubBankW-1:0];
      end
      if (return_valid_s1_q[reader]) begin
        return_bank_s2_q[reader] <= return_bank_s1_q[reader];
        return_sub_s2_q[reader]  <= return_sub_s1_q[reader];
      end
      if (return_valid_s2_q[reader]) begin
        return_data_q[reader] <= ram_rdata_i[return_bank_s2_q[reader]][return_sub_s2_q[reader]];
      end
    end
  end

  assign lane_rd_valid_o = return_valid_q[NumLaneReads-1:0];
  assign lane_rd_data_o = return_data_q[NumLaneReads-1:0];
  assign wb_rd_valid_o = return_valid_q[NumReaders-1:NumLaneReads];
  assign wb_rd_data_o = return_data_q[NumReaders-1:NumLaneReads];

endmodule
