module mpim_host_rbuf_store
  import mpim_pkg::*;
#(
  parameter int unsigned NumPorts = DefNumPorts,
  parameter int unsigned Slots = 32,
  localparam int unsigned SlotW = $clog2(Slots),
  localparam int unsigned PortW = $clog2(NumPorts),
  localparam int unsigned NumBanks = 4,
  localparam int unsigned BeatCntW = BeatIdxW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // piece data from the vault ports
  input  logic         [NumPorts-1:0] vp_host_r_valid_i,
  input  piece_rdata_t [NumPorts-1:0] vp_host_r_i,
  output logic         [NumPorts-1:0] host_vp_r_ready_o,

  // skid heads, and the beats already in each slot
  output logic         [NumPorts-1:0]               head_valid_o,
  output piece_rdata_t [NumPorts-1:0]               head_o,
  input  logic         [   Slots-1:0][BeatCntW-1:0] slot_count_i,
  input  logic                                      cut_i,
  input  logic         [   PortW-1:0]               cut_port_i,

  // beats written, one per bank and cycle
  output logic      [NumBanks-1:0]            fill_valid_o,
  output logic      [NumBanks-1:0][SlotW-1:0] fill_slot_o,
  output beat_idx_t [NumBanks-1:0]            fill_beat_o,
  output logic      [NumBanks-1:0]            fill_err_o,
  output logic      [NumBanks-1:0]            write_busy_o,

  // one host beat read from two banks
  input  logic                      read_i,
  input  logic       [   SlotW-1:0] read_slot_i,
  input  logic       [         1:0] read_pair_i,
  output beat_data_t [NumBanks-1:0] rdata_o
);

  localparam int unsigned BankW = 2;
  localparam int unsigned RowW = SlotW + 1;
  localparam int unsigned BankDepth = 2 * Slots;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [RowW-1:0] row_t;

  // two-beat skid per port, so that the ready to the vault port is a flop
  logic [NumPorts-1:0] skid_head_valid_q;
  piece_rdata_t [NumPorts-1:0] skid_head_q;
  logic [NumPorts-1:0] skid_spare_valid_q;
  piece_rdata_t [NumPorts-1:0] skid_spare_q;
  logic [NumPorts-1:0] skid_take;
  logic [NumPorts-1:0] skid_pop;
  logic [NumPorts-1:0] skid_head_load;

  // beats at the skid heads
  slot_t [NumPorts-1:0] in_slot;
  beat_idx_t [NumPorts-1:0] in_beat;
  logic [NumBanks-1:0][NumPorts-1:0] bank_req;
  logic [NumBanks-1:0][NumPorts-1:0] bank_grant;
  /* verilator lint_off UNUSED */
  // the one-hot grant selects the data, the index only the slot
  logic [NumBanks-1:0][PortW-1:0] bank_grant_port;
  /* verilator lint_on UNUSED */
  logic [NumBanks-1:0] wr_valid;
  slot_t [NumBanks-1:0] wr_slot;
  beat_idx_t [NumBanks-1:0] wr_beat;
  beat_data_t [NumBanks-1:0] wr_data;
  logic [NumBanks-1:0] wr_err;
  logic [NumBanks-1:0] ram_wr_valid_q;
  row_t [NumBanks-1:0] ram_wr_row_q;
  beat_data_t [NumBanks-1:0] ram_wr_data_q;

  logic [NumBanks-1:0] bank_req_en;
  logic [NumBanks-1:0] bank_write;
  row_t [NumBanks-1:0] bank_addr;
  row_t ram_row;

  // bank of a beat: slot parity and beat parity, so one host beat is one row of two banks
  function automatic logic [BankW-1:0] bank_of(logic slot_odd, logic beat_odd);
    return {slot_odd, beat_odd};
  endfunction

  function automatic row_t row_of(logic [SlotW-2:0] slot_pair, logic [1:0] pair);
    return {slot_pair, pair};
  endfunction

  // skid buffers
  assign host_vp_r_ready_o = {NumPorts{rst_ni}} & ~skid_spare_valid_q;
  assign skid_take = vp_host_r_valid_i & host_vp_r_ready_o;
  assign skid_head_load = ~skid_head_valid_q | skid_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_head_valid_q  <= '0;
      skid_spare_valid_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (skid_head_load[port]) begin
          skid_head_valid_q[port]  <= skid_spare_valid_q[port] || skid_take[port];
          skid_spare_valid_q[port] <= 1'b0;
        end else if (skid_take[port]) begin
          skid_spare_valid_q[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (skid_head_load[port] && skid_spare_valid_q[port]) begin
        skid_head_q[port] <= skid_spare_q[port];
      end else if (skid_head_load[port] && skid_take[port]) begin
        skid_head_q[port] <= vp_host_r_i[port];
      end
      if (!skid_head_load[port] && skid_take[port]) begin
        skid_spare_q[port] <= vp_host_r_i[port];
      end
    end
  end

  // bank requests
  always_comb begin
    bank_req = '0;
    for (int port = 0; port < NumPorts; port++) begin
      in_slot[port] = skid_head_q[port].piece[SlotW-1:0];
      in_beat[port] = slot_count_i[in_slot[port]][BeatIdxW-1:0];
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_req[bank][port] = skid_head_valid_q[port] &&
            (bank_of(in_slot[port][0], in_beat[port][0]) == BankW'(bank));
      end
    end
  end

  // one write per bank and cycle
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_arb
    mpim_rr_arb #(
      .NumReq(NumPorts)
    ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(bank_req[bank]),
      .advance_i(1'b1),
      .grant_o(bank_grant[bank]),
      .grant_idx_o(bank_grant_port[bank]),
      .grant_valid_o(wr_valid[bank])
    );

    // and-or selects on the one-hot grant, so no index is decoded on the data path
    always_comb begin
      wr_slot[bank] = '0;
      wr_beat[bank] = '0;
      wr_data[bank] = '0;
      wr_err[bank]  = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        if (bank_grant[bank][port]) begin
          wr_slot[bank] = wr_slot[bank] | in_slot[port];
          wr_beat[bank] = wr_beat[bank] | in_beat[port];
          wr_data[bank] = wr_data[bank] | skid_head_q[port].data;
          wr_err[bank]  = wr_err[bank] | skid_head_q[port].err;
        end
      end
    end
  end

  // a head leaves with its bank write or as the high half of a cut-through beat, so a port
  // waits only on a bank conflict, never on host data
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      skid_pop[port] = skid_head_valid_q[port];
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (bank_req[bank][port] && !bank_grant[bank][port] &&
            !(cut_i && (cut_port_i == PortW'(port)))) begin
          skid_pop[port] = 1'b0;
        end
      end
    end
  end

  assign head_valid_o = skid_head_valid_q;
  assign head_o = skid_head_q;
  assign fill_valid_o = wr_valid;
  assign fill_slot_o = wr_slot;
  assign fill_beat_o = wr_beat;
  assign fill_err_o = wr_err;
  assign write_busy_o = ram_wr_valid_q;

  // return ram, four banks with fills first. A fill is written one cycle after
  // its arbitration so that the port mux ends in flops rather than at the macro.
  assign ram_row = row_of(read_slot_i[SlotW-1:1], read_pair_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_valid_q <= '0;
    end else begin
      ram_wr_valid_q <= wr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wr_valid[bank]) begin
        ram_wr_row_q[bank]  <= row_of(wr_slot[bank][SlotW-1:1], wr_beat[bank][2:1]);
        ram_wr_data_q[bank] <= wr_data[bank];
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam bit SlotOdd = (bank >= 2);

    assign bank_write[bank]  = ram_wr_valid_q[bank];
    assign bank_req_en[bank] = ram_wr_valid_q[bank] || (read_i && (read_slot_i[0] == SlotOdd));
    assign bank_addr[bank]   = ram_wr_valid_q[bank] ? ram_wr_row_q[bank] : ram_row;

    mpim_ram_1rw #(
      .Depth(BankDepth),
      .Width(VaultDataW)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (bank_req_en[bank]),
      .write_i(bank_write[bank]),
      .addr_i (bank_addr[bank]),
      .wdata_i(ram_wr_data_q[bank]),
      .rdata_o(rdata_o[bank])
    );
  end

endmodule
